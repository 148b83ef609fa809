Beatrice-MCR loops
==================

Beatrice-MCR closes two kinds of loop. The media clock servo (``bmcr_servo``) steers the synthesizer from the phase errors of the reference stream, and the rate estimator (``bmcr_rate_est``) steers the read position of every resampled stream from its own timestamps and its fill level. Both are type-II proportional-integral loops whose gains are right shifts, and both follow the arithmetic of the Beatrice-MCR unit specification, sections Media clock servo and Rate estimator. This document gives their implementation, the linear analysis behind the default gains and the lock-time budget.

Servo implementation
--------------------

The servo has one 34-bit adder, one arithmetic right shifter of the fresh error and one comparator, which a sequencer steps through two jobs: the commit of a measurement and the tick. A measurement is reduced at the ports to ``departure - due`` in two 32-bit halves and a borrow. The commit subtracts ``CODEC_LATENCY << 16`` as a low and a high step, saturates E, compares its magnitude with half a frame and then updates ``phase_error_o`` and either keeps E as the fresh measurement or, while the servo is unlocked and the magnitude exceeds half a frame, discards it with a pulse on ``realign_o``. The tick forms P, ``I + P`` with I before the update, D and the anti-windup gate, ``I + D``, the clamped integrator, ``I + P`` with the new integrator and its clamp and the gear-change sum in eight cycles and writes the loop state in the ninth. In that cycle the comparator holds the gear-change sum against the limit, which with the saturation flags of the update decides the hand-over at an unlock, and a tick without a measurement compares its n with the registered n of the last update to decide whether the word drops its proportional term. The shifts scaled to the measurement interval are registered every cycle from the gain registers, the lock state and the count of ticks without a measurement, and the first shift of a tick comes one cycle after it starts, so it sees a lock dropped in that cycle. The adder selects and the comparator's bound selects are registered from the next state, work has an operand select of its own, and the adder selects its upper half by the carry out of its lower half, so that no state decode and no full-width ripple sits in one cycle. The rate estimator takes the same adder, comparator and E saturation from its own instance of ``bmcr_loop_alu``, and both units count their lock runs in ``bmcr_lock_runs``. The estimator's operand selects are one-hot flops decoded from the next state. The clamps use the registered ``FREQ_LIMIT`` and its negation, so they take no adder cycle.

The jobs run in the order in which their events reached the ports, and a measurement goes first when both came in the same cycle. A tick takes the steps that arrived up to its own cycle. A reference change drops the lock at once unless a tick is waiting or running, and then after that tick. At the same point it drops the fresh measurement and a measurement that is waiting or being committed, which then changes neither ``phase_error_o`` nor ``realign_o``, because these measurements belong to the old reference.

.. list-table::
   :header-rows: 1

   * - event at the ports in cycle t, sequencer idle
     - effect
   * - ``ref_meas_valid_i``
     - ``realign_o`` and ``phase_error_o`` change in cycle t + 7
   * - ``step_i``
     - taken by the first tick whose pulse comes in cycle t or later
   * - ``ref_change_i``
     - ``locked_o`` falls in cycle t + 1, or after a tick that is waiting or running
   * - ``tick_i``
     - ``freq_valid_o`` pulses in cycle t + 10 with the new word on ``freq_o``

A tick that meets a commit in progress starts when the commit ends, at most five cycles later. Ticks must be at least 16 cycles apart, and the time base issues one every 48,000 cycles. A measurement that arrives while the one before it is still being committed replaces it, so the older one changes neither ``phase_error_o`` nor the fresh measurement. Measurements of the reference come one per packet, so this does not happen in operation.

Rate estimator implementation
-----------------------------

The estimator has three measurement slots, because at most three streams are resampled at once and each sends at most one measurement per word-clock period. A measurement of stream s is reduced at the ports to ``departure - due`` modulo 2^48, as a low half of 32 bits, a high part of 16 bits and a borrow, and written into the lowest free slot with its stream number, its overshoot operand and its fill. A measurement of a stream that is not resampled in that cycle is dropped without a product job.

One sequencer serves the full slots, lowest first, with a 34-bit adder, a 34-bit work register, a 32-bit register for E and one comparator. Each slot also takes the frame period operand, formed from the measurement's ``period`` and the stream's rate in the cycle in which the measurement arrives. The sequencer issues the product job with the overshoot operand read from the slot and waits for the result. For an overshoot of two samples or more the multiplier has read the operand as negative, and one more adder step adds the frame operand shifted left by 11 to the shifted product. It then forms ``U - O - (theta << 8)`` as a low pass of 32 bits and a high pass of which only 16 bits are kept, in which every subtraction keeps its own carry between the two, and saturates E. For a first measurement the sequence stops after U, which it writes into O, and clears theta and T. Otherwise it compares E with the lock thresholds and runs the fill loop, the ratio integrator and the ratio offset in turn. The work register shifts by eight or by one bit per cycle, so a shift by k takes ``k / 8 + k % 8`` cycles plus one, and a left shift saturates to 32 bits as it goes. The fill target, the codec latency, the loop shifts, thresholds and limits are read while the sequence runs.

.. list-table::
   :header-rows: 1

   * - part of the sequence
     - cycles
   * - product job, with the job accepted at once and the result two cycles later
     - 4, and 5 for an overshoot of two samples or more
   * - ``U - O - theta`` and the saturation of E
     - 10
   * - thresholds, fill error, trims, ratio integrator and offset
     - 15
   * - the four shifts
     - 4 plus the shift cycles, 19 with the default gains and at most 42
   * - total with the default gains
     - 52

The new state of a stream shows on its outputs one cycle after the sequence ends. The slot is read in place and stays taken until its measurement has been written, so a stream's next measurement must not arrive before then. A slot whose stream stops being resampled is emptied at once, except the one in the sequencer, which stays taken until the sequence ends. Three slots still suffice then, because the stream of that slot is no longer resampled and a stream that has just become resampled (the old reference) sends its first measurement after the next word-clock edge. With three resampled streams waiting at once the last one is written after three sequences, at most 228 cycles with any gains and prompt product jobs, which is far inside a word-clock period. A stream that stops being resampled while its measurement is in the sequencer abandons it. The product job still runs to its response, and nothing is written.

A step sets the first flag of a stream at once, except for a stream whose measurement is in its slot. That stream's flag is set when the measurement has been written, so that the step takes effect after every measurement that arrived before it. While a stream is not resampled its ratio, R, the ratio offset, the saturation flags, the counts and the lock are held at zero, the first flag is set and its slot is emptied. O, theta and T are not cleared, because the first measurement loads them before any other use.

Rules where the specification leaves a choice
---------------------------------------------

.. list-table::
   :header-rows: 1

   * - item
     - rule
   * - limits
     - ``FREQ_LIMIT`` and ``FILL_LIMIT`` of 2^31 or more act as 2^31 - 1
   * - saturation flags
     - set when the output clamp changes the value, so a sum equal to the limit sets no flag
   * - anti-windup
     - D is zeroed when it is positive after an upper saturation or negative after a lower one, and when it is positive with ``I + P`` above L or negative with ``I + P`` below -L. The second test uses the unclamped sum of the integrator before the update and the new P.
   * - lock counts
     - saturate at 255. The servo's run grows by one at every tick that keeps it, the estimator's at every measurement that keeps it, and lock or unlock happens when the run after the current error reaches ``LOCK_COUNT`` and that error is good or bad
   * - count clearing
     - The servo's good and bad runs end at a step, on entering holdover, at a change of reference, at a realignment and while the enable is low. The rate estimator's counts are cleared only while the stream is not resampled.
   * - enable low
     - the servo ignores measurements, steps, reference changes and ticks. I, Y, the saturation flags, the counts and holdover are held at zero, a fresh measurement is dropped and the servo is unlocked. ``phase_error_o`` and ``freq_o`` keep their last values.
   * - holdover
     - entered once when the count of ticks without a measurement reaches ``HOLDOVER_TICKS``, and the count saturates at 65,535. The proportional term is dropped earlier, at the first tick without a measurement whose n exceeds that of the last update: the second tick without a measurement with 125 us packets and the twelfth with 1 ms packets. The n of the last update is cleared while the enable is low and kept through steps and changes of reference.
   * - half a frame
     - the measurement's ``period`` and the rate of ``stream_ctl_i[ref_select]`` are taken in the cycle in which the measurement arrives, and a measurement that replaces one in its commit brings its own
   * - first measurement
     - O takes U, theta and T are cleared, and R, the ratio offset, the saturation flags, the counts, the lock and ``phase_error_o`` are left unchanged, also for the first measurement after a step
   * - differences
     - ``U - O - theta`` is formed modulo 2^48 and ``F`` exactly in 33 bits, before they are saturated or shifted
   * - stream reset
     - a stream that is not resampled clears its lock and ``phase_error_o`` with its ratio state, from the cycle after it stops, and pulses ``lock_change_o`` when it was locked

Loop model
----------

Let E be the phase error in the unit of the specification (2^-16 ns) and Y the correction in 2^-32. A correction Y held for one update period T (in ns) moves the phase error by ``-Y * T * 2^-16``, so the plant gain per update is ``g = T / 65,536``, which is 1.907 at 125 us and 15.26 at 1 ms. With ``Kp = 2^-KP_SHIFT`` and ``Ki = 2^-KI_SHIFT``, and the integrator updated before the output, the closed loop obeys

.. code-block:: text

   E[n+1] = E[n] - g * (I[n] + Kp * E[n]),   I[n] = I[n-1] + Ki * E[n]
   z^2 - (2 - g*Kp - g*Ki) * z + (1 - g*Kp) = 0

For small gains this is the continuous loop with ``wn = sqrt(g*Ki) / T`` and ``zeta = g*Kp / (2 * sqrt(g*Ki))``. Settling below is the time for the slower pole (radius r) to decay to 2 %, ``T * ln(50) / -ln(r)``. A measurement taken late in an update period reaches the plant up to one period later. The column "r delayed" gives the pole radius with that extra period and shows that each loop keeps its damping. The rate loop has the same plant with the ratio offset in place of Y.

Default gains
-------------

The defaults are set for 125 us packets, one measurement per 125 us tick. The servo scales its own gains to longer packet intervals as the next section describes.

.. list-table::
   :header-rows: 1

   * - loop
     - KP_SHIFT
     - KI_SHIFT
     - g*Kp
     - g*Ki
     - wn (rad/s)
     - zeta
     - r
     - r delayed
     - settling
   * - servo acquisition
     - 2
     - 5
     - 0.477
     - 0.0596
     - 1,953
     - 0.98
     - 0.843
     - 0.856
     - 2.9 ms
   * - servo tracking
     - 4
     - 9
     - 0.119
     - 0.00373
     - 488
     - 0.98
     - 0.946
     - 0.952
     - 8.8 ms
   * - timestamp loop
     - 6
     - 13
     - 0.0298
     - 0.000233
     - 122
     - 0.98
     - 0.985
     - 0.985
     - 32 ms

Tracking runs four times slower than acquisition at the same damping, so the gear change at lock leaves the transient shape alone. A frequency step of 100 ppm after lock (for example a change of local time rate) peaks at 79 ns of phase error with the tracking gains, inside the 100 ns target, and 10 ppm peaks at 8 ns. Measurement noise of +/-1.3 ns (the word-clock timestamp) moves the tracking output by about 1.2 ppm peak per update, which is 0.15 ns of phase per update.

Measurement interval
--------------------

With N ticks between measurements the loop updates once per N ticks and g grows to N times 1.907. The gain registers hold the gains for one measurement per tick, and the servo scales them with n, log2 of N rounded (the Beatrice-MCR unit specification, section Media clock servo). A continuous loop keeps its natural frequency and damping when the proportional gain stays as it is and the integral step grows with the time it covers, which is ``KI_SHIFT - n``. Per update that makes g*Kp grow by N and g*Ki by N^2, and for the acquisition gains at 500 us and 1 ms that leaves the stable range (g*Kp = 1.9 and 3.8). Two floors therefore hold every update near the fastest well-damped loop that its rate allows. ``kp >= n + 1`` keeps g*Kp at or below 0.95, so one update never corrects more than the error it measured, and ``ki >= n + 2`` keeps g*Ki at or below 0.48. At the floors the per-update poles lie at 0.47 and 0.10, and the loop settles in about five updates.

.. list-table::
   :header-rows: 1

   * - loop, packet interval
     - shifts used
     - g*Kp
     - g*Ki
     - r
     - r delayed
     - settling
   * - servo acquisition, 125 us
     - 2, 5
     - 0.477
     - 0.0596
     - 0.843
     - 0.856
     - 2.9 ms
   * - servo acquisition, 250 us
     - 2, 4
     - 0.954
     - 0.238
     - 0.746
     - 0.793
     - 3.3 ms
   * - servo acquisition, 500 us
     - 3, 4
     - 0.954
     - 0.477
     - 0.471
     - 0.659
     - 2.6 ms
   * - servo acquisition, 1 ms
     - 4, 5
     - 0.954
     - 0.477
     - 0.471
     - 0.525
     - 5.2 ms
   * - servo tracking, 250 us
     - 4, 8
     - 0.238
     - 0.0149
     - 0.907
     - 0.912
     - 10.0 ms
   * - servo tracking, 500 us
     - 4, 7
     - 0.477
     - 0.0596
     - 0.843
     - 0.847
     - 11.4 ms
   * - servo tracking, 1 ms
     - 4, 6
     - 0.954
     - 0.238
     - 0.746
     - 0.749
     - 13.3 ms

Here "r delayed" is the pole radius when the word that answers a measurement takes effect one tick later, which is the most the tick grid adds. The tracking loop keeps its continuous behaviour up to 1 ms. A 100 ppm frequency step after lock peaks at 88 ns with 1 ms packets, and at 100 ns when the answer comes one tick late. The timestamp loop of the rate estimator is not scaled, and its gains for 1 ms packets are those below.

.. list-table::
   :header-rows: 1

   * - timestamp loop, 1 ms packets
     - KP_SHIFT
     - KI_SHIFT
     - wn (rad/s)
     - zeta
     - settling
   * - same per-update dynamics as at 125 us
     - 9
     - 16
     - 15.3
     - 0.98
     - 259 ms

Fill loop
---------

A change of theta moves the time at which the timestamp loop plays each index, so after that loop has settled the fill level moves by ``delta_theta / frame_ns`` in its own unit (2^-16 samples). The fill loop therefore sees a static plant of gain ``G = 1 / frame_ns`` and is of type I through its integrator T. Its proportional path adds a loop gain of ``2^-FILL_KP_SHIFT * G``, which is 5e-5 at the default of 0, so it only passes a small fraction of the fill noise (one sample moves theta by 1 ns). The integrator gives a first-order loop with a time constant of ``T / (2^-FILL_KI_SHIFT * G)`` updates.

.. list-table::
   :header-rows: 1

   * - rate
     - frame
     - time constant, 125 us
     - bandwidth
     - timestamp loop wn / fill bandwidth
   * - 48 kHz
     - 20.8 us
     - 0.65 s
     - 1.5 rad/s
     - 79
   * - 96 kHz
     - 10.4 us
     - 0.33 s
     - 3.1 rad/s
     - 40
   * - 192 kHz
     - 5.2 us
     - 0.16 s
     - 6.1 rad/s
     - 20

The default ``FILL_KI_SHIFT`` of -2 keeps the fill loop at least 20 times slower than the timestamp loop at every rate. Its time constant is eight times longer with 1 ms packets and the ratio of bandwidths stays the same, so the fill shifts need no change there. Because a resampled stream starts at equilibrium and the timestamp loop is of type II, a talker drifting by 100 ppm leaves the fill level in place once the timestamp loop has settled. The transient phase error of that drift peaks at 0.3 us, or 0.015 samples at 48 kHz. The trim is limited to ``FILL_LIMIT`` (2.56 ms by default, 123 samples at 48 kHz). A fill error that drives the timestamp loop into the ratio clamp is taken out at the slew of the clamped ratio, during which the fill integrator holds. The ten samples left by a change of the network delay do that at fill gains 16 and 32 times the reset ones, while at the reset gains they move the trim by about 320 ppm and the ratio stays off its clamp. Ten samples at 48 kHz take at least 217 ms with a talker 40 ppm fast, and the ratio returns to the talker's rate only some time after the slew. Without the hold, T winds up over the slew and the fill swings past the target by about as much as it started off.

Acquisition and lock time
-------------------------

The reference starts within half a frame period of its due time, so the initial phase error is at most 10.4 us at 48 kHz. While ``I + P`` lies beyond the 1,000 ppm limit the output is saturated and the anti-windup holds the integrator, so I stays where it was. With one measurement per tick that lasts until E falls below 262 ns, and with 1 ms packets below 1,049 ns. The phase slews at 1,000 ppm less the synthesizer's own offset, which takes up to 11.6 ms at 900 ppm. Once in the linear range the integrator takes up the 100 ppm offset and the loop settles with the time constants above, and a good run of ``LOCK_COUNT`` ticks (2 ms at the default of 16) follows.

The table gives the lock times at 48 kHz over 21 starting errors across the half frame and both signs of a 100 ppm synthesizer offset, with +/-1.3 ns of measurement noise, counted from the first tick. The unit tests ``unit_servo_lock_time`` and ``unit_servo_lock_time_1ms`` measure the 125 us and 1 ms rows on the RTL (``make test TEST=unit_servo_lock_time`` and ``make test TEST=unit_servo_lock_time_1ms``). A fixed-point model of the same servo and plant gives the other rows and the last column, in which every word takes effect one tick after the measurement that it answers.

.. list-table::
   :header-rows: 1

   * - packet interval
     - median
     - worst
     - worst, word one tick late
   * - 125 us
     - 7.75 ms
     - 13.75 ms
     - 13.75 ms
   * - 250 us
     - 8.0 ms
     - 12.75 ms
     - 14.0 ms
   * - 500 us
     - 8.5 ms
     - 13.5 ms
     - 15.0 ms
   * - 1 ms
     - 10.0 ms
     - 16.0 ms
     - 17.0 ms

At 96 kHz and 192 kHz the half frame is shorter, and the model gives worst lock times of 7.9 ms and 5.0 ms with 125 us packets and 12.0 ms and 10.0 ms with 1 ms packets. The 20 ms target thus leaves at least 3 ms for the reference to start playing after the enable. In the model no error exceeded 11 ns after lock, or 46 ns with the word one tick late.
