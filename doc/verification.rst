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
   * - time base
     - ``bmcr_timebase_tb``
     - the time base with a local time source on the core clock (64-bit ns and 16 fraction bits, advanced by a rate-corrected increment near 2.604 ns, with rate changes and steps) and a word clock asynchronous to the core clock, compressed to half periods of 24 to 4,010 cycles, against a model of the unit's rules
   * - netlist start from unknown values
     - ``bmcr_reset_x_tb``
     - the synthesized or routed netlist with idle inputs, a running word clock and one APB read, started with every flop and macro word unknown and checked for unknown control outputs after reset (the synthesis document gives the figures)

The model packages are ``bmcr_model_pkg`` (registers, commit checks, the ingress rules, rings and counters), ``bmcr_resampler_model_pkg`` (the resampler's arithmetic, bit-exact) and ``bmcr_loop_model_pkg`` (the servo and rate loops, bit-exact, with linear loop theory for their responses).

The top-level testbench also runs on a netlist when ``BMCR_NETLIST`` is defined. It then instantiates ``bmcr_top`` without parameters and leaves out every bind and hierarchical reference into the RTL, and the fakeram macros are simulated with the models in ``dv/gate``. Only ``bringup`` is run that way.

Two monitors are bound to the servo and the rate estimator and record every measurement at their ports (``ref_meas_i``, ``rate_meas_i``) for the top-level loop tests. The property modules of the servo, the rate estimator and the ingress are bound to their units in every top-level test as well (section Formal proofs).

Reference samples encode their stream, channel and index, so the codec models prove that no sample is played twice or skipped once the stream is at full level, and that the mute ramp moves by one step per frame. Resampled outputs are compared with the resampler model applied to the samples that the talker sent, at the read position that the ratio gives.

The model classifies each packet against the tail and horizon that the scheduler publishes to the ingress, sampled in the cycle in which the packet's first beat is taken, and ignores them after a start or resynchronization until play valid has been low, as the Beatrice-MCR unit specification states in section Ingress. This view is the one input of the model taken from the design. A resampled stream's floor(x) cannot be read back from its codec output, because the output of a code ramp matches sample codes far from the read position. In ``packet_kinds`` on seed 1 an estimate from the output lay about 67 frames behind the published floor(x) and then fell back by a further 68 frames at a gap, which made the model drop a packet as an overrun that the ingress rightly accepted. The position itself is checked by the output comparisons. A netlist run has no such signal and estimates the view from the codec output instead.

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
     - 64 channels at 48 kHz with clustered packet bursts and AXI backpressure, no lost group or port underrun, the jitter-buffer port budget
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
     - a word-clock edge left out, a bit-clock reset pulse and an edge three bit clocks after another, which restarts the period in play without an event, each with the recovery to integrity
   * - ``registers``
     - reset values, access types, ``pslverr``, byte strobes, W1C, counters, commit refusals, coefficient read-back
   * - ``back_to_back_events``
     - every ordered pair of gap, duplicate, late, malformed, disabled-stream and in-sequence packets, 0 to 40 idle cycles apart, on every event bit and counter
   * - ``play_view_bounds``
     - on the reference and on a resampled stream, a packet at the horizon (late) and one past it (discontinuity), a first frame at the tail plus D (dropped whole) and one short of it (the gap and one frame commit, the rest is cut), each placed against the published tail just after it moves
   * - ``late_index_pairs``
     - an in-sequence packet and a packet late by index on a playing reference, in both orders and 0 to 40 idle cycles apart, on every event bit and counter
   * - ``index_wrap``
     - reference and resampled streams across index 0x8000_0000 and across zero
   * - ``lock_time``, ``lock_time_minus``
     - lock within 20 ms from a synthesizer 100 ppm off, both signs, at the reset acquisition gains
   * - ``departure``
     - every reference sample after lock within +/-100 ns of its due time plus ``CODEC_LATENCY``
   * - ``fill_settle``
     - a talker drifting by +100 ppm and one by -100 ppm. From 35 ms after the talkers start, every ``FILL`` read over 12 ms (the held sample, taken just after the latest commit) lies within +/-2 samples of the target and none reads zero, ``RATIO`` is at the talker's rate plus the fill trim's slope, and no sample is skipped or repeated
   * - ``ts_wrap``, ``ts_wrap48``
     - the 32-bit presentation time and the 48-bit internal time wrap during lock without disturbance
   * - ``time_step``
     - local time and the talkers step forward and back together, relock without a break in the reference
   * - ``ref_loss``
     - the reference talker stops, holdover holds the integrator, the talker returns, realignment and relock
   * - ``ref_switch``, ``ref_switch_ramp``
     - change of reference at run time, in place and with the ramp when look-ahead is short, with small rings and short latency. After the ramp, ``FILL`` of the restarted stream is read once it leaves zero at the stream's first measurement, at most 3 ms after the stream resumes, and must lie within 8 samples of the target
   * - ``ref_switch_old_ramps``
     - change of reference from a reference with 500 us of latency, so fewer than 32 plus ``PACKET_FRAMES`` samples lie ahead of its read index, to a resampled stream. Its talker sends random samples between 2^20 and 2^22, so every frame at a mute shift of 23 or more is silent and the group that restarts it hits ``cover_ref_change_ramp``. Read back from the codec log, the old reference plays its own samples at full level for at most 20 frames after the commit, then 24 frames one mute step apart down to silence, then a ramp from shift 24 whose first audible frame, and the one after it, are the resampler's outputs at a whole x, muted. Each later frame is one step louder at the read position that the position tracker finds about one sample on, since the ratio can move during the ramp. From full level on the tracker follows it with no slip, ``FILL`` lies within 8 samples of the target after its first measurement, the new reference relocks and plays every sample, and neither stream sets an event
   * - ``ref_switch_200ppm``
     - change of reference from a talker at -100 ppm to a resampled stream whose talker runs at +100 ppm, committed at the moment that puts the first measurement of the new reference within ``LOCK_THRESHOLD``. The servo's runs are replayed from the ticks and measurements at its ports with both runs ended and the fresh measurement dropped at ``ref_change_i``, and ``locked_o`` must rise within 20 cycles after the tick at which that good run reaches ``LOCK_COUNT``, never before. After lock every sample of the new reference leaves within +/-100 ns of its due time plus ``CODEC_LATENCY`` for 10 ms, and none is skipped or repeated
   * - ``wclk_half_glitch``
     - word-clock edges at 0, 256 and 512 bit clocks on a locked 2-channel reference, once after a wrap (the edge at 0 held low, so the count wraps there) and once after an edge. By the interface's period rule the edge at 256 cuts the period after the wrap and starts one after the edge, and the edge at 512 starts one in both cases. Every frame of the reference from one period before the edge at 0 to bit 1,536 must start at the rule's bit with the rule's length and play silence or the rule's index, and ``PORT_UNDERRUN`` and ``GROUP_MISSED`` stay clear, because the group is sent by bit 64
   * - ``glitch_period``
     - three resampled 16-channel streams with one-frame packets, so that every word-clock edge reports three measurements while the resampler keeps the multiplier busy, and 24 glitches of the word clock 3 to 26 bit clocks after an edge. Every product job must carry the frame operand of the period that its measurement carries, the U of every measurement (departure minus the overshoot time, due and ``CODEC_LATENCY``) must stay within 100 ns of the first, and ``RATIO`` of every stream, read every few microseconds, must stay within its spread over 3 ms before the glitches plus 5 ppm, where a product job that took the glitch's period moves it by hundreds of ppm. The fill loop is shifted out so that the ratio shows the timestamp loop alone
   * - ``ref_switch_records``
     - a change of reference while both streams hold a record, with one-frame packets so that they always do. After the write of ``REF_SELECT`` neither the servo nor the rate estimator receives a measurement of either stream in its old role, both resume in their new roles within 5 ms, and every reference measurement of the new reference carries a zero overshoot
   * - ``ref_change_lock_drop``
     - three changes of reference on a locked servo with ``LOCK_COUNT`` 4: to a resampled stream at 48 kHz, to one at 96 kHz and to a disabled stream. ``STATUS.SERVO_LOCK`` must read 0 and ``IRQ_STATUS.SERVO_LOCK_CHANGE`` 1 at the first APB poll two word-clock periods and one servo tick after the ``COMMIT`` write. After a change to a playing stream the lock must return within 20 ms, and not before three ticks after the first measurement of the new reference. After the change to the disabled stream it must stay low for 1 ms
   * - ``phase_error_zero``
     - ``RATIO``, ``PHASE_ERROR`` and ``STATE.LOCK``, polled every 50 us, read zero for a stream that waits after a restart, for a stream that has become the reference and for a resampled stream that has been disabled, each after its ``PHASE_ERROR`` read non-zero while it was resampled
   * - ``enable_pulse``
     - ``CTRL.ENABLE`` pulses of 100 core cycles whose second write lands 6 to 10 core cycles after a rising edge of ``wclk_i`` and at seeded offsets, and the same with one stream's ``CFG.ENABLE`` committed on and off. Every port stays silent and on its frame timing, no assertion fails, and a later enable plays the three streams
   * - ``reset_bclk_phase``
     - six resets of the bit-clock domain during traffic on four 16-channel ports, each asserted at a seeded phase of the core clock and held 3 to 12 bit clocks. A monitor requires ``live_o`` and ``space_o`` of every port to change only at a rising edge of ``clk_i``. Every port must have a frame at the third word-clock edge after each reset, and no ``PORT_UNDERRUN`` or ``GROUP_MISSED`` from then on. The hang that a fall of these signals near a core clock edge could cause is not reachable in a simulation without delays, so the monitor is what fails on a port whose bit-clock reset reaches the core side unsynchronized
   * - ``stale_at_ring_depth``, ``gap_at_ring_depth``, ``overrun_first_frame``, ``fill_register``, ``runtime_commit``, ``lost_group_skip``, ``reset_edges``
     - directed cases found by mutation testing: packet outcome at exactly one ring, no timestamp from a packet without a committed first frame, the ``FILL`` register, a run-time commit of a playing stream, a group restarted by an edge three bit clocks after another at 192 kHz, and the first word-clock edges after a core reset
   * - ``fill_at_tap_window``, ``negative_gap_silence``, ``negative_start_in_gap``, ``negative_realign``, ``missed_group_record``
     - directed cases for the last surviving mutants: a resampled stream whose newest tap lies exactly one index below the commit index plays with no ``UNDERRUN`` (fill target 33). Negative samples, which the integrity code never is, play as zero at the end of every mute ramp: around merged gaps on a reference and a resampled stream, when a reference starts playing inside the ramp before a recorded gap, and through a realignment at 192 kHz. A 16-channel reference group lost at a moved edge gives no measurement, and every later ``SERVO_PHASE_ERROR`` lies between zero and the edge's shift, with 1 us of margin
   * - ``missed_group_frames``
     - a 192 kHz reference of four channels whose word-clock edge comes 260 to 276 bit clocks after the one before, three times, so that the port misses the group of the new period while the scheduler still has two of its four frames to produce. A monitor on the scheduler's ports (``push_o``, ``entry_o``, ``report_valid_i``, ``report_i``) requires, for each missed report of a group whose start entry was pushed and of which two frames or more were still to come, that at most one frame of that group's entries is pushed from the next cycle on and that the next group start pushed carries the following tag. From reset on, the first report of the port must carry tag 0 and every later one the tag after the one before. The test fails unless it sees three such missed reports, more than 50 reports and ``GROUP_MISSED``. It does not run on a netlist
   * - ``fill_arrival``
     - a resampled stream whose 6-frame packets land half a frame after a word-clock edge, with the synthesizer at a fixed rate and no fill trim. The packets' timestamps stay while their arrival moves one frame later every eight packets, up to five frames. ``FILL``, read two frames after each arrival, must hold one level within 0.05 samples at each delay and drop by one sample per frame of delay within 0.25 samples, and every measurement in a hold must carry that level within 0.05 samples. With seed 1 (``make test TEST=fill_arrival SEED=1``) ``FILL`` reads 65 to 60 for delays of zero to five frames. The RTL that sampled the fill in the frame that records a measurement fails the test, with ``FILL`` from 60 to 65 at no delay and 59 at delays of two to five frames
   * - ``fill_arrival_edge``
     - ``fill_arrival`` with 16-channel packets sent at the word-clock edge, so that the preparation of a frame falls inside the writes of every packet. That preparation reads the whole index from before the packet and takes no new sample, and the first frame prepared after the packet's writes samples it, so ``FILL`` and every measurement of a hold must carry the same level as in ``fill_arrival``. With seed 1 ``FILL`` reads 65 to 60 for delays of zero to five frames and all 50 measurements compared carry that level
   * - ``fill_edge_sweep``, ``fill_edge_sweep_96k``
     - a resampled stream of 6-frame packets (16 channels at 48 kHz, 8 at 96 kHz) whose timestamps stay on their grid while the arrival of its packets is swept over one word-clock period, in steps of 25 ns from 300 ns before an edge to 75 ns after it and of 250 ns from there on, so that the writes of some packets straddle a preparation at many cycle offsets. The word clock runs 60 ppm fast, so that the ratio stays off one and consecutive whole samples differ, and the test reads ``RATIO`` before every packet to confirm it. Every packet must give exactly one held sample, after its last commit move and within two word-clock periods of it, ``FILL`` read before the next packet must equal that sample, every ``FILL`` read must lie within 0.05 samples of one level once the groups between the packet's edge and its sample are added back (at 96 kHz a level one sample lower is also accepted, since the second frame of a group can take the sample), and every record must carry the sample of the latest packet or of the one before. The RTL that sampled a preparation inside a packet's writes fails both (14 and 3 packets with a short sample before their last commit move)
   * - ``paced_source_start``
     - a resampled 8-channel stream whose source presents each beat of its 6-frame packets 990 core cycles after the one before, so a packet's writes take 46,530 of its 48,000 cycles, with the locked reference's packets between at full speed. At eight phases of the packets over one word-clock period ``STATE`` must read playing within two groups of the first whole packet and the port must follow the resampler model. ``FILL``, read after each packet, must equal the commit index after it minus the tracked read position of one of the frames prepared in the two groups after it within 0.01 samples, and lie within 2 samples of the target (three less after the packets are delayed by three frames with their timestamps kept), with ``RATIO`` within 250 ppm
   * - ``paced_reference_start``
     - a 2-channel reference whose beats come 3,900 core cycles apart, so its writes cover 42,900 of the 48,000 cycles of a packet interval. From the enable it must play within one group of its first packet's due time, lock within 20 ms and keep every sample within 100 ns of its due time for 2 ms. After commits that put its first beats at eight phases over one word-clock period it must align again each time, with the lock held and its samples within 100 ns
   * - ``paced_start_fill``
     - a one-channel resampled stream whose beats are paced over about 98 % of the packet interval. A monitor of the scheduler's state requires the stream to start at a packet boundary behind the commit index and every fill sample to be a packet boundary minus the read position, with more than 20 samples in 6 ms. It reads internal signals and does not run on a netlist
   * - ``look_ahead_paced_switch``
     - an 8-channel reference whose 6-frame packets are paced over about 86 us, with enough latency that more than 32 + ``PACKET_FRAMES`` samples always lie between its read index and its commit index, moved to stream 1 and back four times. At each change the old reference must go on in place exactly when the commit index, as the preparation read it, lies more than that far ahead, which a monitor of the scheduler's state checks. It does not run on a netlist
   * - ``ref_change_bclk_reset``
     - a change of reference to a resampled stream 30 us into a bit-clock reset, on a locked servo with ``LOCK_COUNT`` 4. ``STATUS.SERVO_LOCK`` must read 0, ``IRQ_STATUS.SERVO_LOCK_CHANGE`` 1 and the servo must have had one ``ref_change_i`` pulse at the first poll two word-clock periods and one tick after the ``COMMIT`` write, and stay so until the reset ends. After the release the new reference aligns with its ramp, locks again no sooner than three ticks after its first measurement and plays every sample within 100 ns of its due time, and the old reference restarts with a resampler ramp near its fill target and follows the model, with no further ``ref_change_i`` pulse
   * - ``ref_change_bclk_back``
     - a change of reference and, 300 us later, a change back within one bit-clock reset. Each must reach the servo as one ``ref_change_i`` pulse within the same bound, the second with no lock change. After the release stream 0 aligns and locks again as the reference and stream 1 restarts resampled, with two pulses in all
   * - ``commit_overlap``
     - a stream is moved onto the words of a playing stream whose own commit is refused in the same ``COMMIT``: the refused stream stops with its ``REFUSAL`` and ``COMMIT_ERROR``, the moved stream plays its reference samples intact from its new words
   * - ``commit_overlap_orders``
     - the same for every ordered pair of streams, with each of the four field refusals, so that a moved stream checked before the refused one is itself refused for the overlap. Each pair starts with ``ENABLE`` written low and high again, after which every port stays silent until its talker runs
   * - ``commit_random``
     - random enable commits and ``COMMIT`` writes of several streams with overlapping, misfitting and invalid configurations. After each, ``STATE.REFUSAL``, ``COMMIT_ERROR`` and the running streams match the model, and every running stream plays its own talker's samples (integrity on the reference, the resampler model elsewhere), so no two share a word. The reference's talker sends sample codes and the others send random samples, because the outputs of a code ramp also fit read positions up to a few hundredths of a sample from the true one, and the model's position tracking can follow such a position once the ratio moves
   * - ``commit_turns``
     - shadow writes after a ``COMMIT`` of all four streams, ending before, in and after the cycle of each stream's turn: a turn uses exactly the writes whose access phase ends by the cycle in which it starts, and the next commit takes the rest
   * - ``double_gap``
     - a second gap 1, 6, 12, 23 and 47 frames after a first one, with the look-ahead of 1 ms that merges every pair: missing samples play as zero, the mute shift moves by one step a frame at most, the whole ramp precedes the first gap, the samples between the gaps are silent, and full level returns after the second gap
   * - ``wclk_short``, ``wclk_long``
     - on a locked reference and a resampled stream, one word-clock edge 112 bit clocks early (with a 16-channel reference, so a group is lost) or 88 late, twice with the grid kept and then as one period of the wrong length: the events of the interface's period rule, no realignment, and from the next edge on every reference sample plays the index due at its departure within half a frame and the resampled read position goes on by one ratio a frame. The departure error is reported, since the loops see the moved edge as a phase error
   * - ``bringup_random``, ``ref_bypass_random``, ``resample_ratio1_random``, ``reset_core_random``, ``reset_bclk_random``
     - the same tests with every flop of the design starting from a random value
   * - ``unit_resampler*``
     - bit-exact outputs with random stalls, rounding and saturation, the table ends and mirror point at fraction zero, coefficient access timing, reset, and the precision figures below
   * - ``lock_time_1ms``, ``lock_time_1ms_minus``
     - lock within 20 ms with 1 ms packets from a synthesizer 100 ppm off, both signs, at the reset acquisition gains, then every reference sample within +/-100 ns for 10 ms
   * - ``fill_offset``, ``fill_offset_minus``
     - the network delay of a resampled stream's packets drops or rises by ten frames after its first measurement while the timestamps stay, with the fill gains and trim limit written through ``FILL_SHIFTS`` (``KP_SHIFT`` -4, ``KI_SHIFT`` -7) and ``FILL_LIMIT`` (0x7FFF_FFFF). The ratio clamp bounds the correction (the unit specification, Rate estimator), so the test waits until ``RATIO`` has stayed off its clamp for 2 ms, and fails if that has not happened by the bound of ten samples at 1,000 ppm less the talker's drift in the direction of the correction (217 ms and 200 ms) plus the 32 ms that the timestamp loop takes to settle. Once the slower loop has settled to 2 % (the fill loop, whose time constant is 20 ms at the test's ``FILL_SHIFTS``, in 80 ms), ``FILL`` must lie within +/-2 samples of the target over 10 ms, ``RATIO`` must be at the talker's rate and off its clamp, and no sample may be played twice or skipped. Every ``FILL`` read must show the held fill sample of the scheduler's status, every measurement record must carry a sample held in the three frame periods before its report, and the last commit of every packet must be followed by a new sample within two frame periods. The status shows a new sample only when its value changes, and over a packet of n frames the sample stays the same when the read position advances by n within 2^-16 samples. A packet over which the ratio lies within 2^-16 / n of one (2.5 ppm for six frames) is therefore counted apart and not judged
   * - ``fill_offset_cross``
     - the setup and reset fill gains of ``fill_offset_reset_minus`` with the talker 250 ppm fast, so that within 250 ms of the ten-frame delay change the talker's packets cross a frame boundary every 83 ms and the ratio passes one, where the fill correction of about 320 ppm at first has decayed to the talker's offset. The fill cannot settle in that time, so every ``FILL`` read from the change on must be a sample of a whole packet, and the fill sampling checks of ``fill_offset`` must pass. A held sample is taken to have caught a packet part way when another sample follows it before the writes of the next packet begin
   * - ``meas_count_plus1000``
     - a 48 kHz resampled stream at +1,000 ppm with two-frame packets, so its timestamps lie two groups apart. Over 48 ms, which holds at least one step of floor(x) over a timestamped index, from 6 ms after lock, every timestamp gives exactly one measurement at the rate estimator's ``rate_meas_i``, matched to its packet by the due time, with an overshoot in [0, 2) samples, and the steps of floor(x) over a timestamped index give overshoots of one sample or more
   * - ``freq_limit_max``, ``freq_limit_max_minus``
     - ``FREQ_LIMIT`` written far above its largest value, with a reference talker 4,500 ppm fast or slow. The register reads as its largest value after whole-word and single-lane writes, the frequency word reaches that value and never passes it, and over 20 ms with the servo at the limit at least 100 reference measurements return and the servo never enters holdover
   * - ``unit_servo_*``
     - bit-exact frequency words, responses against linear loop theory for 125 us and 1 ms measurement periods, lock qualified over ticks with measurements at any spacing (``unit_servo_lock_ticks``), lock time from 100 ppm at 125 us and 1 ms measurement periods, holdover, steps, realignment, clamps. ``unit_servo_realign`` sends measurements whose own period differs from ``period_i``, with an error between the two half frames, and expects the bound of the measurement's period. ``unit_servo_lock`` expects the integrator kept and the word at the limit after the unlock from a 5 us phase step, and ``unit_servo_holdover`` expects I + P at the first tick without a measurement and the integrator alone at the second. ``unit_servo_ref_change`` changes the reference while a fresh measurement waits for its tick and expects the lock only at the fourth good error after the change, with ``LOCK_COUNT`` 4
   * - ``unit_rate_*``
     - bit-exact ratios, loop and fill responses, clamps, lock, start at equilibrium, fill errors of +/-10 samples at the reset gains against the fill loop's theory (``unit_rate_fill_plus10``, ``unit_rate_fill_minus10``), the fill taken from the record and never from the status (``unit_rate_fill_record``), overshoots up to four samples at every rate (``unit_rate_overshoot``), the frame period of the product job taken from the period that each of three waiting measurements carries (``unit_rate_period_held``), and a ten-sample fill error within the reset trim limit that drives the ratio into its clamp, where the fill integrator must hold and the fill return without swinging past the target by more than two samples (``unit_rate_fill_authority``). A ratio is checked against the talker plus the slope of the trim, because the timestamp loop follows a trim that still moves
   * - ``unit_sched_meas_role``
     - the measurement sequencer of the scheduler with a record of each stream made under each reference selection and finished under each: a record goes to ``ref_meas_o`` only if it was made by the reference and its stream is still selected, to ``rate_meas_o`` only if it was made by a resampled stream that is still not selected, and is dropped otherwise, with the departure at the reported edge
   * - ``unit_timebase_edges``
     - thousands of word-clock rises at random phases while ``edge_time_o`` wraps at 2^48 ns, every output checked every cycle. A timestamp must equal T[k] + inc/2 within two units, where T[k] is the local time registered at the edge at which the synchronizer's first flop first sees the rise, and lie within half an increment of the pin's own time, with a mean error near zero
   * - ``unit_timebase_reset``, ``unit_timebase_reset_low``
     - core resets at random points, with the word clock high over the release, rising in the reset, rising from just before the first clock edge after the release, in flight through the synchronizer, and a second reset in the first cycle after the first. The rate may change by 10 % or the time may jump while the reset lasts, and a step may follow at the second or third advance. No edge pulse, timestamp or valid period may come from before the first rise sampled after the release. ``unit_timebase_reset_low`` keeps the word clock low from before each reset until 20 cycles after its release
   * - ``unit_timebase_step``
     - steps forward and back from 3 ns to 1 s, by 2^36 and 2^64 units (the moduli of the tick grid and of ``edge_time_o``), a stalled advance, one of -1 unit, steps in consecutive cycles and between the two edges after a step, steps just before and after a tick. One ``step_o`` per step, the period invalid until two more edges, the tick grid re-anchored
   * - ``unit_timebase_rate``
     - rate changes within +/-500 ppm, single advances at exactly the edge of the step window and one unit beyond it, a climb to +8 % in steps of 2,000 ppm and back, a change of 6 % that is no step and one of 6.6 % that leaves the increment behind
   * - ``unit_timebase_random``
     - a seeded mixture of the above
   * - ``unit_timebase_tick``
     - ``tick_o`` in the cycle after the first cycle whose registered local time reaches the grid point, after reset, a step and a second reset. The other time base tests take the pulse latency of their first tick and hold every later tick to it

Failing tests are listed with their reason in ``dv/tests/known_failures.txt``. They stay in the lists and do not fail ``make test``, which reports their number.

Jitter-buffer port budget
-------------------------

Probes bound to the request of the jitter-buffer RAM, the resampler's job and tap read handshakes and the time base's edge pulse count, for every word-clock period, the cycles in which the RAM port is busy and the cycles in which the resampler issues a tap read, and for every job the reads that lost the port. ``full_load`` counts over the 250 checked frames after start-up. It fails if the mean busy cycles exceed the budget of the unit specification, if a period has the port busy for more than its 8,000 cycles or the resampler issuing for more than 6,144, or if a job takes more than 128 issue cycles (64 plus one per lost read). ``make test TEST=full_load`` on seed 1 gave these figures over 215 whole periods and 10,380 jobs.

.. list-table::
   :header-rows: 1

   * - figure
     - mean
     - worst
     - limit
   * - busy cycles of the jitter-buffer port a period
     - 3,152.3
     - 3,664
     - mean 4,224, worst 8,000
   * - issue cycles of the resampler a period
     - 3,122.1
     - 3,463
     - 6,144
   * - taps read by the resampler a period
     - 3,072.0
     - 3,072
     -
   * - issue cycles of one job
     -
     - 128
     - 128

The mean port load matches the 48 resampled outputs at 64 taps, the 64 received samples and the 16 bypass reads of a period to within a fraction of a cycle. The worst period holds the writes of packet bursts that arrive together. The worst job lost the port on every one of its 64 reads, which meets its limit exactly.

Resampler precision
-------------------

The precision tests drive the resampler RTL with the real coefficient table and a long 24-bit tone, with the read position advancing by a constant ratio. A Python check fits the ideal tone at the exact read positions to the output by least squares and measures the residual with a four-term Blackman-Harris window. THD+N is the residual power from 20 Hz to 20 kHz over the tone power, and the worst image is the largest residual spur up to half the sample rate. The same measurement of a SciPy floating-point model of the resampler shows the loss of the fixed-point arithmetic, and a spur of known level is injected to calibrate the measurement.

Loop responses
--------------

The servo and rate estimator tests compare the recorded errors with the sampled linear loop of the same gains and with continuous loop theory from ``bmcr_loop_model_pkg``. The fill loop's theory integrates the timestamp loop and the fill loop together in continuous time, with the trim and its integrator clamped at ``FILL_LIMIT``. Once the timestamp loop has followed a change of theta, the fill moves by theta divided by the frame period, so on its own the fill loop is of first order with a time constant of the frame period times 2^``FILL_KI_SHIFT`` updates (5,208 updates, or 0.65 s with 125 us packets, at 48 kHz and the reset gains), and it leaves any fill error beyond ``FILL_LIMIT`` divided by the frame period. The theory has no ratio clamp and no hold of the fill integrator, so it serves only where the ratio stays inside its limit. The ten-sample fill tests allow 5 % of the fill's move along the trajectory and 10 % on the time to half of the move, because the sampled loop runs a fraction of an update behind the continuous one and the timestamp loop's g*Kp of 0.03 shifts its timing by a few percent. The further 0.002 to 0.003 samples cover the truncation of the shifts.

.. list-table::
   :header-rows: 1

   * - fill error of 10 samples at 48 kHz, reset shifts
     - ``FILL_LIMIT``
     - half of the move after
     - fill error at the end
   * - ``unit_rate_fill_plus10``, seed 1, 1,500 measurements
     - 2,560,000 (10 us)
     - 144 measurements
     - 9.52 samples
   * - ``unit_rate_fill_plus10``, seed 1, 3,000 measurements
     - 655,360,000 (reset, 2.56 ms)
     - 1,287 measurements
     - 5.62 samples

The estimator follows the theory. With a trim limit of 10 us the fill keeps all but 0.48 samples of the error. The reset limit of 2.56 ms holds 123 samples at 48 kHz, so the error is taken out at the fill loop's own time constant, and after 3,000 measurements 5.62 samples remain. The figures come from ``make test TEST=unit_rate_fill_plus10 SEED=1``, and ``unit_rate_fill_minus10`` gives the same with the opposite sign.

The top-level loop tests give these results with seed 1, each measured by ``make test TEST=name SEED=1``. ``fill_offset`` and ``fill_offset_minus`` simulate about 290 ms each. Run on one simulation thread each, as ``make test`` runs every test, they reached about 200 ms in 900 s of wall time beside the rest of the suite on 8 cores, so a test's wall-clock limit (``TEST_TIMEOUT``) is 1,800 s.

.. list-table::
   :header-rows: 1

   * - test
     - result
   * - ``lock_time``, ``lock_time_minus``
     - lock after 10.9 ms and 9.3 ms
   * - ``lock_time_1ms``, ``lock_time_1ms_minus``
     - lock after 13.8 ms and 12.8 ms, with the servo's shifts scaled to one measurement per 8 ticks
   * - ``departure``
     - worst 5.4 ns from due plus ``CODEC_LATENCY`` over 20 ms after lock
   * - ``fill_settle``
     - ``FILL`` 47.79 to 47.84 and 48.16 to 48.21 for a target of 48, no slip, with the held fill sample
   * - ``fill_offset``
     - ``FILL`` 9.95 samples over the target after the delay change. ``RATIO`` is at its clamp for 144.5 ms in all and leaves it 189.4 ms after the change (bound 217.0 ms), and 80 ms later ``FILL`` reads 0.05 to 0.11 samples over the target, with ``RATIO`` at 110.7 ppm against the talker's 40.0 ppm, inside the tolerance of 87.2 ppm that the fill trim's slope gives. All 523 ``FILL`` reads show the held sample, all 2,246 records carry one, and all 2,244 packets are followed by a new sample
   * - ``fill_offset_minus``
     - ``FILL`` 9.97 samples under the target after the delay change. ``RATIO`` is at its clamp for 140.9 ms and leaves it 187.7 ms after the change (bound 200.3 ms), and 80 ms later ``FILL`` reads 0.02 to 0.06 samples over the target, with ``RATIO`` at 85.6 ppm against 40.0 ppm and a tolerance of 46.9 ppm
   * - ``fill_offset_cross``
     - passes. ``FILL`` 10.03 samples under the target after the delay change and 10.04 at worst over the 250 ms after it, since the fill cannot settle in that time. All 2,568 ``FILL`` reads show the held sample, all 2,007 records carry one, and none of the 2,524 reads from the change on is a sample of a packet caught part way. Of the 2,007 packets, 464 came at a ratio that allows an equal sample and 320 of those showed no new value, and every other packet was followed by a new sample. The RTL that sampled a preparation inside a packet's writes fails it, with two reads 3 samples under the whole sample that replaced them 19 us later, 115 ms and 197 ms after the change. The test simulates 260 ms, about 16 minutes on one thread beside other runs
   * - ``meas_count_plus1000``
     - 1,153 measurements for 1,153 timestamps, one with an overshoot of one sample or more, none of two or more
   * - ``ref_switch_200ppm``
     - first measurement of the new reference 3.6 ns early, lock 26 ticks after the change of reference, at the tick at which the good run from the change reaches ``LOCK_COUNT``, and a worst departure of 3.9 ns over the 10 ms after lock
   * - ``glitch_period``
     - all 1,323 product jobs over the glitches carry their measurement's period, U of every measurement within 4.0 ns, ``RATIO`` within 2.6 ppm of its mean before the glitches against bounds of 6.9 ppm
   * - ``wclk_half_glitch``
     - after a wrap the edge at 256 cuts the period, its frame plays silence and the grid is kept (the frame at bit 1,536 leaves 1.9 ns early). After an edge the edges at 256 and 512 both start a period, so the reference plays every later index one frame early (20,834 ns), as the rule gives. What the servo does after that is not checked
   * - ``ref_switch_records``
     - no measurement of either stream in its old role after the write, 205 reference measurements of the new reference and 128 rate measurements of the old one within 5 ms

Each loop figure test was also run once on seed 1, on the RTL before the last fixes of the time base, scheduler and rate estimator were merged, against a copy of the testbench with one planted fault, to show that it fails when its figure is missed. Acquisition gains written as ``KP_SHIFT`` 5 and ``KI_SHIFT`` 11 make ``lock_time`` lock after 27.4 ms, and it fails. The same gains pass ``lock_time_1ms``, because with one measurement per 8 ticks the servo scales them to 5 and 8, the gains the loop theory gives for 1 ms packets, while ``KP_SHIFT`` 8 and ``KI_SHIFT`` 14 make it fail. A ``CODEC_LATENCY`` written 150 ns above the value that the testbench expects fails ``departure``. A ``FILL_TARGET`` written 3 samples above fails ``fill_settle`` on its ``RATIO`` check only, because the sampled ``FILL`` moves in steps of ``PACKET_FRAMES`` and read 47.99 for the test's target of 48, so its ``FILL`` window does not see an offset of half a packet. ``ref_switch_200ppm`` fails on the servo RTL from before the lock runs were ended at a change of reference (lock two ticks after the change at the first good error, then 201 ns after lock), and ``glitch_period`` fails on the rate estimator RTL that took ``period_i`` when the measurement started (four product jobs with a glitch's period, ``RATIO`` at its clamp). ``unit_rate_period_held`` fails on a copy of the loop model that takes the nominal period for the product. The ``_minus`` variants share their code with the tests above and were not run with a fault.

Time base
---------

The time base testbench reads the specification's latency as follows. The local time source is a register on the core clock, so the value that ``time_i`` shows after a rising edge is the local time at that edge, one cycle older than the edge that registers it. L counts the whole cycles strictly between the cycle in which the synchronizer's first flop holds the rise and the detection cycle. With a steady advance the timestamp is then T[k] + inc/2 whatever the depth of the detection pipeline, and the testbench changes rates and steps only away from word-clock rises so that this holds. The specification gives no cycle for ``edge_o`` and ``step_o``. The testbench accepts an edge pulse up to six cycles after the detection cycle, well inside the latency of the port's report of the same edge, which the specification orders after the pulse, and a step pulse up to six cycles after the cycle that registers the stepped time. ``period_valid_o`` may turn high in the cycle after the second edge pulse.

The results below come from ``make test TEST=name SEED=1``.

.. list-table::
   :header-rows: 1

   * - test
     - result
   * - ``unit_timebase_edges``
     - passes, timestamp error against the pin from -0.497 to +0.498 increments with a mean of -0.005
   * - ``unit_timebase_reset``, ``unit_timebase_reset_low``, ``unit_timebase_step``, ``unit_timebase_rate``, ``unit_timebase_random``
     - pass
   * - ``unit_timebase_tick``
     - passes. Every tick comes in the cycle after the first cycle whose registered local time reaches the grid point.

Long runs
---------

``dv/tests/long.tests`` holds runs that take too long for CI, and ``make test TEST_LISTS=dv/tests/long.tests TEST=name`` runs one of them. Each simulates about 3.3 s, which took about 105 minutes in the simulator on one thread of an 8-core machine shared with other runs, and far longer on a heavily loaded one, so a run should set ``TEST_TIMEOUT=0``, which turns the time-out of a test off.

``fill_offset_reset`` and ``fill_offset_reset_minus`` are ``fill_offset`` and ``fill_offset_minus`` at the reset ``FILL_SHIFTS`` (``KP_SHIFT`` 0, ``KI_SHIFT`` -2) and ``FILL_LIMIT`` (2.56 ms), which the test reads back before it waits. Their check times come from the fill loop. At these gains the loop is of first order with a time constant tau of ``frame_ns * 2^FILL_KI_SHIFT`` updates (5,208), 651 ms at 48 kHz with one measurement per 125 us packet. Ten samples of fill error move theta by 40 ns an update at first, which the timestamp loop follows at 320 ppm, so the ratio stays inside its clamp and the loop stays linear. The timestamp loop settles in 32 ms and is of type II, so it adds almost no lag. A fill error e0 then decays as ``e0 * exp(-t / tau)``.

.. list-table::
   :header-rows: 1

   * - point after the delay change
     - rule
     - time, ten samples
     - left of the change
   * - fill inside +/-2 samples
     - tau ln(e0 / 2)
     - 1.05 s
     - 2 samples
   * - check time, 2 % of the change left
     - tau ln(50)
     - 2.55 s
     - 0.2 samples
   * - steady value
     - 5 tau
     - 3.26 s
     - 0.07 samples

The sampled fill adds its own disturbance. It is taken at a frame boundary, so it lies up to one sample under the fill just after the packet landed and steps by one sample each time the talker's packets cross a frame (see ``fill_arrival``), every 0.52 s with a talker 40 ppm fast. A first-order loop answers this sawtooth with a steady swing of ``FILL`` from about 0.57 samples above the target to 0.43 below it, inside the +/-2 samples. Over 10 ms from the check time every ``FILL`` read must lie within +/-2 samples of the target, and so must every read after it, one each 100 us. Over 10 ms from the steady value ``FILL`` must lie within +/-2 samples, ``RATIO`` must be at the talker's rate within 8 ppm plus the fill trim's slope and never at its clamp, the fill sampling checks of ``fill_offset`` must pass, no sample may be skipped or repeated over the whole run and no stream may set an event. The test notes ``FILL`` and ``RATIO`` every 100 ms against the first-order decay, lists every read outside +/-2 samples from the check time on with the held sample that replaced it, and reports the last read outside +/-2 samples against tau ln(e0 / 2) and the worst distance from the target in both windows.

Both pass on the RTL of this release with seed 1 (``make test TEST_LISTS=dv/tests/long.tests TEST=fill_offset_reset TEST_TIMEOUT=0``, and the same for ``fill_offset_reset_minus``).

.. list-table::
   :header-rows: 1

   * - figure
     - ``fill_offset_reset``
     - ``fill_offset_reset_minus``
   * - fill error just after the change
     - +9.993 samples
     - -10.003 samples
   * - last ``FILL`` read outside +/-2 samples (first-order loop)
     - 1,266.7 ms after the change (1,047.4 ms)
     - 1,120.1 ms after the change (1,048.0 ms)
   * - worst distance from the target over 10 ms from the check time (2,546.9 ms)
     - 0.207 samples
     - 0.203 samples
   * - worst distance from the target over 10 ms from the steady value (3,255.2 ms)
     - 0.253 samples
     - 0.384 samples
   * - ``RATIO`` at the end, talker 40.002 ppm fast
     - 32.150 ppm
     - 27.934 ppm
   * - ``FILL`` reads that were not the held sample, records without a held sample, packets without a new sample
     - 0 of 33,389, 0 of 26,133, 0 of 26,132
     - 0 of 33,389, 0 of 26,129, 0 of 26,130
   * - packets at a ratio that allows an equal sample, not judged
     - 0
     - 15 of 64

The last read outside +/-2 samples comes 72 and 219 ms later than the first-order loop gives, well before the check time. No sample was skipped or repeated, and no stream set an event.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the harnesses in ``dv/formal``. Each harness holds one unit, starts it from reset, leaves its inputs free apart from the stated assumptions and binds a property module to it, by name where a property needs an internal register. The properties are written as clocked assertions of one expression each, which both SymbiYosys and the simulators take. A proof that fails, ends undecided or runs out of time fails the target.

.. list-table::
   :header-rows: 1

   * - proof
     - unit and size
     - properties
     - assumptions
     - kind
     - in the simulator
   * - ``async_fifo``
     - port FIFO, 4 entries of 2 bits, two free clocks
     - nothing lost or duplicated and order kept (each popped entry equals the pushed entry of the same count, the counts restarting while both sides are in reset), never read while empty, never written past full
     - no flush, and each side's reset taken and released on an edge of its own clock
     - unbounded (PDR)
     - ``formal_props``, ``formal_props_swapped``
   * - ``toggle_sync``
     - toggle synchronizer, two free clocks
     - each pulse arrives exactly once, within three destination clock edges
     - the source sends again only once the last pulse has arrived
     - unbounded (PDR)
     - ``formal_props``, ``formal_props_swapped``
   * - ``sched_arb``
     - jitter-buffer arbiter
     - one access a cycle, grants only to requesters, a bypass read in the cycle of its request, no idle cycle while a write or tap waits, a data write or a tap passed over at most once by the other, zero-fill writes last
     - none
     - unbounded (PDR)
     - ``formal_props``, ``formal_props_swapped``
   * - ``resampler``
     - resampler, 8 taps per job
     - one result per job in job order, a job's result only after all of its taps, no tap read without a job that needs it
     - jobs and requests hold until taken, a job window of at least one tap inside its ring
     - bounded, 40 cycles
     - ``formal_props``, ``formal_props_swapped``
   * - ``servo``
     - media clock servo, frequency limit free in every cycle
     - integrator, output and frequency word inside the frequency limit that clamped them
     - none
     - bounded, 40 cycles
     - every ``bmcr_tb`` test, every ``unit_servo`` test
   * - ``rate_est``
     - rate estimator, four streams, with the loop state of every stream cut (free at every step) and the fill limit free in every cycle
     - every write of the ratio integrator and of the ratio offset inside 1,000 ppm, and every write of T and theta inside the fill limit that clamped it, whatever the loop state before it
     - none
     - bounded, 46 cycles
     - every ``bmcr_tb`` test, every ``unit_rate`` test
   * - ``ingress``
     - ingress with its beat FIFO and timestamp store (store contents free)
     - every data and zero-fill write lies inside the ring of its packet, copied from the stream's active configuration. Each stream's commit index moves only in the cycle after one in which its ``writing`` flag was high, apart from the move of a start or resynchronization, the flag is high only while the stream holds the packet, and no write is presented after the flag falls until the next packet is taken. The whole index equals the commit index while the flag is low and moves only as the flag falls or at a start or resynchronization
     - accepted partitions only, a configuration changes only with its restart pulse, beats hold until taken
     - bounded, 26 steps of half a cycle (13 core cycles), because the beat FIFO's clock gates sample their enables on the falling edge. A cover run reaches the first commit move after a start and the first fall of the flag at step 23, so the writing and whole index properties are checked over the first packet only. A planted fault that publishes the commit index as the whole index fails the proof at step 23. The bound ends inside the first packet, which is always a start, so the whole index of a later packet (the commit index at its decision) is checked only in the simulator, by ``a_whole_at_rise`` and ``a_whole_moves_at_end`` in every top-level test
     - every ``bmcr_tb`` test

Every property module also runs in the simulator. The harnesses of the FIFO, the synchronizer, the arbiter and the resampler instantiate their property modules, and ``formal_props`` and ``formal_props_swapped`` drive the four harnesses with random stimulus that keeps to the assumptions, with the two clocks of the FIFO and the synchronizer in both speed orders. The property modules of the servo, the rate estimator and the ingress are bound to their units by the bind files that the proofs read, so they run in every top-level test and in every test of the servo and rate estimator unit testbenches. A netlist run leaves these binds out. The ingress proof's assumptions are stimulus constraints and stay in its harness, because in the block the register file and the talker provide them.

``FREQ_LIMIT`` and ``FILL_LIMIT`` can be written while the loops run, as several tests do. The clamp properties therefore hold while the limits change, and the proofs leave the limits free. A servo tick clamps the integrator and the output in different cycles, and the unit specification clamps a value only when it is written, never when the limit alone changes. Each stored value is therefore held to the largest frequency limit in force from the last idle cycle before the tick that wrote it to the cycle of the write, and it keeps that bound until it is written again. The frequency word carries the output as the tick leaves it and is held to the same bound. The rate estimator compares T or theta with the fill limit in one cycle and clamps it in the next, and theta is negated in a third, so each write of T or theta is held to the largest fill limit of its own cycle and the two before it. With a constant limit each bound is the limit itself.

The bounds are short because the tools slow down sharply with depth on these units. The rate estimator writes the loop state of each stream through clock gates, which a proof on one clock cannot follow, so its harness cuts that state and checks every write instead of the stored values. The stored values, which follow the writes through the gates, are checked in the simulator by the estimator's own assertions. Within 46 cycles a stream takes its first measurement and a second one runs to the write of its ratio offset, so every clamp is reached. The ingress bound covers the first packet's first writes (a cover run reaches the first data write at step 21). The address of each resampler tap (ring base plus the slot, wrapping at the depth) is checked in the simulator only, because the proof of it did not finish. Each proof was seen to fail on a fault planted in a copy of its unit (a FIFO that claims one more free entry, a read from the wrong entry, a synchronizer latency bound of one edge, a job that ends one tap early, a servo without its clamp and one whose limit register takes a new limit only while the servo is disabled, which both fail at step 17, a rate estimator whose trim clamp never acts and one without its integrator clamp, which fail at steps 31 and 40, ring slots that do not wrap). The second servo fault cannot be seen by a property that reads the unit's own limit register, so the servo properties take the limit from the register file.

``make formal FORMAL_JOBS=2`` on the shared machine, at a load of 25 to 30 on its 8 cores, passed 7 of 7 proofs with these wall-clock times, the servo in a run of its own (``FORMAL_PROOFS=servo``). A quiet machine takes less.

.. list-table::
   :header-rows: 1

   * - proof
     - kind
     - time
   * - ``async_fifo``
     - unbounded
     - 149 s
   * - ``toggle_sync``
     - unbounded
     - 13 s
   * - ``sched_arb``
     - unbounded
     - 10 s
   * - ``resampler``
     - 40 cycles
     - 874 s
   * - ``servo``
     - 40 cycles
     - 487 s
   * - ``rate_est``
     - 46 cycles
     - 937 s
   * - ``ingress``
     - 26 half cycles
     - 429 s

Mutation testing
----------------

A script draws one-line faults across the RTL units from a fixed seed and a fixed list of operators, and the table of faults, the test that should catch each and its result is kept with it. ``make mutants`` applies each row marked for CI to a copy of the design and runs its test.

The table holds 30 rows, half in control logic. Eleven rows left it when the area work removed their lines, and eleven rows were drawn in their place by the same script and seed. A row is matched by the text of its line, so the line numbers follow the RTL. m48 followed the servo's adder into the loop arithmetic that the servo and the rate estimator share, with the same fault. Every row is marked for CI. A row that the table marks as equivalent has its proof run by ``make mutants`` as well, beside the simulations, and it counts as proved only when the proof passes and its test does not kill it. ``make mutants MUTANTS=all`` gave these results on the RTL before the shared loop arithmetic and the held fill sample were merged. After that merge the rows whose lines moved or whose units changed (m03, m11, m15, m24, m33, m36, m39, m43, m47 and m48) were run again with the same results, and the other twenty were not:

.. list-table::
   :header-rows: 1

   * - result
     - rows
   * - killed by its test
     - 25: m01, m03, m04, m06, m07, m09, m11, m13 to m15, m30, m31, m33 to m36, m38 to m40, m42 to m44, m46 to m48
   * - proved equivalent
     - 3: m24 and m25 by matching, m45 from reset on a miter
   * - waived
     - 2: m21 and m41
   * - surviving
     - none

The last tests for survivors are ``fill_at_tap_window``, which kills m39, ``missed_group_frames``, which kills m15 and m47, and three tests that play negative samples. The integrity code of the top-level tests is always positive, so no earlier test could tell the -1 that m41 makes of a negative sample at mute shift 24 from the zero it should be. ``negative_gap_silence``, ``negative_start_in_gap`` and ``negative_realign`` pass with m41 as well: the mutant differs only for a nonzero sample at shift 24, and none of the cases in which the shift reaches 24 brings one there. m41 is therefore waived with that reason. It is not proved, because a miter of it needs the whole scheduler with its RAM.

m15 keeps the scheduler producing a group whose report comes back missed while the group is still being produced. The port discards those entries and the next group still starts in time, so nothing differs at the block's pins, and ``missed_group_record`` and the word-clock, reset and full-load tests pass with it. The unit specification states that the remaining frames of such a group are skipped, so ``missed_group_frames`` checks it at the scheduler's ports. On seed 1 every missed report came with 8 entries of the group still to come, none was pushed after the report without the mutant, and all 8 were pushed with it. m47 starts the port's expected tag at 3, so the first report after reset carries tag 3, and the scheduler, which produces the group after the reported tag, follows it, so ``ref_bypass``, its earlier test, passed with it. The same test checks that the first report of a port carries tag 0 and each later one the tag after the one before.

Proofs
~~~~~~

Each proof compares the module of a row with and without its fault, and the note of the row chooses the method.

A row whose note names ``blacklist=`` nets is proved by Yosys's own equivalence passes. ``equiv_make`` matches every net of the two copies by name, registers and ports included, except the nets listed (``blacklist=none`` lists none). ``equiv_simple`` then proves each match from the matches at the registers and inputs that feed it, and ``equiv_status -assert`` fails unless every match is proved. Both copies start from the same state, which holds because no such fault touches a reset value. m24 changes the select of the measurement pipeline while no measurement waits. The select reaches a register only through ``start_sel`` and ``meas_next_q``, which read it only while ``start_meas`` is high, and that needs a set bit of ``meas_valid_i``, in which case the loop always assigns the select. With ``meas_sel`` left out, all 852 matches of ``bmcr_sched_meas`` are proved in seconds. m25 sets a default that the next line overwrites, and all 11,343 matches of ``bmcr_ingress`` are proved in one to three minutes on the shared machine. The same proof with ``meas_next_q`` loaded with the select instead of the select plus one, as a planted fault, leaves ``meas_next_q`` unproved, and the proof of m47, whose reset value reaches a port, fails on ``tag_q``.

A fault in a reset value, or in data read only with its valid, cannot be shown harmless that way. For such a row the note gives rules, and the proof is a miter of the two copies of the module (``dv/mutants/miter.py``) instead. Both copies take the same inputs and are held in reset in the first cycle, and from the second cycle every output must be equal, except that a data output named by ``valid=`` is compared only while its valid is high and one named by ``after=`` only from the first pulse of its strobe since reset. ``abc pdr`` proves the miter for every depth. m45 changes the reset value of the edge time, which the first edge overwrites and which also enters the first period while ``period_valid_o`` is low. Its miter of ``bmcr_timebase``, with ``edge_time_o`` compared from the first edge pulse and ``period_o`` while ``period_valid_o`` is high, is proved. By the unit specification these outputs are read only as those rules allow, because a report gives a measurement or a verdict only within 256 cycles of a timestamped edge, and the first period is replaced at the second edge, long before a measurement reads it.

Any other row is proved by eqy, partition by partition, with the nets that the note names as ``unmatched=`` left to the partitions that read them. No row uses eqy now. Its ``sat`` strategy passed the planted fault of ``meas_next_q`` above when ``meas_sel`` and ``start_meas`` were unmatched, and it had passed m47, whose module differs at ``report_o``. Its partitions start from an unknown state, and an unknown bit on the side without the fault counts as equal. Run again with the partition's start state set to zero, the same check finds the planted fault, so an unknown state that the solver can keep is the likely cause. m25 and m47 were marked equivalent on eqy's word before, and m47 is now killed by a test.

``tools/run_mutants.sh --prove BUILD ID...`` runs the proofs alone. Each proof stops after ``MUTANT_PROOF_TIMEOUT`` seconds (7,200), and a proof that ends without an answer leaves its row surviving.

Since every row is marked for CI, ``make mutants`` runs the same rows as ``make mutants MUTANTS=all``. The whole run took 3,582 s at two jobs on the shared machine, whose load stood near 30 on its 8 cores, and all of that time went to the proof of m45, which ended 18 s inside the time-out of that run (3,600 s). It had taken 17 minutes on a quieter machine before. The simulations took 2,352 s of job time (813 s of base tests and 1,539 s of rows) and ended long before it, and the proofs of m24 and m25 took 14 s and 185 s. The time of the step on an idle CI machine was not measured, and it is set by the proof of m45.

Coverage
--------

Every test of the lists also runs under Verilator, from one build of each testbench: the top-level testbench with the RTL, the formal harness with the RTL, and each unit testbench with its own files. The test is chosen at run time by ``+TEST``, as in the simulator, and a test must pass in both. ``make coverage`` builds the testbenches, runs every test of every list that ``make test`` runs with ``COV_JOBS`` tests at a time (every core unless set), merges the coverage data of the tests that passed with ``verilator_coverage`` and measures the line and branch coverage of the files under ``rtl/`` alone. CI does not run ``make coverage``, whose whole run takes too long for it, and runs five tests under Verilator with ``make test-verilator`` instead. ``make test-verilator TEST=name`` runs one test, or a comma-separated list, from the same build.

Each test runs under a limit of CPU time that follows its simulated length. ``dv/coverage/run_times.txt`` holds the simulated length and the CPU time of every test in a whole run, and the runner writes the same table for its own run as ``run_times.txt`` in its build folder. A test may use three times the CPU time per simulated microsecond of the slowest test of its testbench in that table, over its own recorded length, plus 60 s. A test with no recorded length gets 900 s, and the runner names such tests. The wall-clock limit is four times the CPU limit, for a machine whose cores are shared. The tests that took the most CPU time start first, because the run cannot end before its longest test, and tests with no recorded time follow the order of ``dv/coverage/long_first.txt``. When a test is made much longer, its row in the table must be taken from a new whole run, or the test can reach its limit.

The target fails when a build or a step cannot run, when a test that is not a known failure fails, when a test reaches its limit or crashes, when line or branch coverage is under 90 %, when an exclusion no longer names its line, when a line of the coverage report cannot be read, or when a cover point below has no hit. A test listed in ``dv/tests/known_failures.txt`` that fails is counted and named but does not fail the target, and one that passes is named too. A known failure that reaches its limit or crashes fails the target. A coverage hole gets a test. A line is excluded only when the design cannot reach it, and every exclusion is listed in ``dv/coverage/exclusions.txt`` by file and line together with the line's text and the reason, so that an exclusion whose line has moved fails the target instead of excluding another line. The runner reads that file and no other.

The build splits the generated C++ into files and functions of bounded size and turns off Verilator's deduplication of identical logic, whose run time grows with the square of the testbench's inlined calls. The files that hold the scheduler's evaluation functions are compiled at ``-O2``. A generated file over 1 MB without them holds test bodies that run once, and it is compiled at ``-O0``, because compiling those files optimized took most of the build time. Verilator looks up the run-time assertion control for every concurrent assertion and cover property each time it is evaluated. No source changes the assertion control at run time, so the build rewrites each lookup in the generated code to keep its first answer, and it leaves a model that does change the control as generated. The APB host is a class, so that its transfers are called rather than copied into every test, and each group of tests runs as a process of its own, so that no compiled function holds every test.

The top-level testbench waits on delays computed at run time (the bit clock's edges, a talker's send times and ``wait_us``). Verilator cannot tell that none of them is zero, so by default it schedules for a ``#0`` and evaluates every process of the design in its active region, together with the testbench's processes. None of these delays is zero, so the top-level testbench is built with ``--no-sched-zero-delay``, which puts the design's flops back in the NBA region. The build then adds a check to the model's inactive region that stops the test with an error, counted as a crash, should a ``#0`` ever be taken. The other testbenches keep the default. The resampler testbench draws delays that can be zero, and the others were not examined for them.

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
   * - ``cover_start_s``
     - the stream restarts with no ``DISCONT`` within 8 cycles of the restart, which is a start by the first rule of packet outcome that takes a packet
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
   * - ``cover_arb_bypass_over_write``, ``cover_arb_bypass_over_tap``
     - an ingress data write, or a tap read, waits while the other is not granted, so a bypass read holds the port
   * - ``cover_arb_write_over_tap``, ``cover_arb_tap_over_write``
     - a data write and a tap read request the port in one cycle and the write, or the tap read, is granted
   * - ``cover_arb_fill_waits``
     - a zero-fill write waits behind a bypass read, a data write or a tap read

Coverage results
~~~~~~~~~~~~~~~~

The figures below come from one run of ``make coverage`` with seed 1 on the RTL of this release, with ``COV_JOBS=4`` under ``nice`` on a machine that ran CI and four long runs beside it on 8 cores. The run took 2,876 s of wall time and 8,504 CPU seconds, 192 s of the wall time the build of the seven testbenches. It merges all 146 tests, which passed. No line is excluded.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - result
   * - lines of ``rtl/``
     - 90 %
     - 98.2 % (2,599 of 2,646)
   * - branches of ``rtl/``
     - 90 %
     - 97.8 % (2,203 of 2,252)
   * - cover points
     - every point hit
     - 70 of 70

No test failed, reached its limit or crashed. The least covered unit is the counter array of the register file (88.6 % of lines and 80.0 % of branches). No test leaves a counter event waiting for the shared incrementer, and none brings a counter to its maximum.

Run time
~~~~~~~~

The run-time profiles below were taken with ``perf record`` on ``bringup`` (2.39 ms simulated, 916,000 core cycles) from the model of ``make coverage``, and the counts of the scheduler's calls with ``perf`` probes on the same model. The machine carried a load of 20 to 35 on 8 cores throughout, which inflates CPU time by an amount that changes with the load, so steps of less than about 10 % cannot be told from the noise.

The testbench makes 2.13 time steps per core cycle, one at each edge of the core clock and the rest at bit-clock edges and the testbench's own delays. In each time step Verilator evaluates the active region's triggers four times and the NBA region twice. The active region has 213 triggers, 206 of them the gated clocks of the clock-gate wrapper (register lanes, codec FIFO entries, the beat FIFO and the rate estimator's state). With the default scheduling for ``#0`` delays the whole design was evaluated in the active region: 27 % of the run time went to the design's processes there, 22 % to the evaluation of the triggers and 11 % to the dispatch of the active region's functions. Built with ``--no-sched-zero-delay``, the design's flops and logic are evaluated in the NBA region, and the profile of ``bringup`` is then the design's evaluation (43 %), the triggers (28 %), the timing scheduler's resumption of waiting processes (8 %), the testbench's processes (7 %), the NBA dispatch (6 %), the register decode of the APB inputs, which runs whenever the testbench drives them (4 %), and the sampling of values for the concurrent assertions (4 %). The number of trigger evaluations is set by the number of time steps and gated clocks, and neither can change without changing the testbench's clocks or the RTL.

.. list-table::
   :header-rows: 1

   * - build of the top-level testbench
     - ``bringup``
   * - hot files at ``-O2``, test bodies at ``-O0``, assertion control lookups cached, default ``#0`` scheduling
     - 21.0 CPU s, 114 us per CPU second
   * - as above, ``--no-sched-zero-delay``
     - 12.4 CPU s, 193 us per CPU second
   * - as above, hot files at ``-O3``
     - 13.1 CPU s against 14.2 CPU s for ``-O2`` run beside it, within the noise, so not taken

Explicit X assignments cost nothing measurable in an earlier profile, so ``--x-assign unique`` is kept. ``--threads`` was not tried, because the run keeps every core busy with one test each and CI has two cores.

In a whole run on an earlier RTL, the 68 top-level tests simulated 1,105 ms in 6,825 CPU seconds, from 125 to 288 us per CPU second by test, and the unit testbenches simulated 1,100 to 3,300 us per CPU second, 189 CPU seconds in all. The longest tests were ``fill_offset`` and ``fill_offset_minus`` (100 ms simulated, 614 CPU seconds each), ``meas_count_plus1000`` (62 ms, 361 s) and ``fill_settle`` (58 ms, 374 s). Under the load each test got about a third of a core.

From these CPU times, ``make coverage`` on the two cores of CI would take about 8,072 / 2 s, 67 minutes, and on 8 cores at least the 614 s of the longest test plus the build. When ``fill_offset`` and ``fill_offset_minus`` simulate about 305 and 288 ms, they add about 2,400 CPU seconds, which gives about 87 minutes on two cores and at least 31 minutes on eight, bounded by ``fill_offset`` alone. With the rest of ``.ci/run`` (17 minutes on 8 cores before this change) the whole of CI is then over 45 minutes on 8 cores and over the 120 minutes of CI on 2 cores, so the 30-minute aim is not met. The CPU times were taken at a load of 20 to 35 on 8 cores, which inflates them by an amount that was not measured.
