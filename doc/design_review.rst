Beatrice-MCR design review
==========================

The architecture was reviewed before design work by reviewers who had no part in it. They worked concrete cases through the plan and reported only faults they could show. A second review of the plan against the requirements followed. Each finding below names the test or run that covers it. Every test named here is in the Beatrice-MCR verification plan.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - Four ports at 48 kHz with 16 channels, three of them resampled, and bursts of packets from all four streams. If a group had to be complete at the word-clock edge, the last entry of the next group could only be written in the last 32 bit clocks of the period, and the bursts would push it past the edge. The port would then play silence and run one group late for good.
     - critical
     - A group starts when its first entry is at the FIFO head at the edge, and each later entry is checked at its own slot. A missing entry plays zero and the port discards the rest of its group. A missed group is discarded when it arrives, and the playout skips one group's frames so the stream never runs late. Ingress writes and resampler taps alternate when both wait.
     - ``full_load``, ``missed_group``
   * - R2
     - The packet sideband has no length. With D = 192 and tail 1000, a 6-frame packet starting at index 1189 passes a first-beat overrun test, and its frames 1192 to 1194 overwrite samples 1000 to 1002 before they play. A beat count that is not a multiple of C is only known at ``tlast``.
     - critical
     - The overrun test is repeated for every frame at the write stage and cuts the packet at the first offending frame. The incomplete last frame is discarded at ``tlast``. The commit index covers complete frames only, and the timestamp is held until ``tlast``.
     - ``overrun``, ``malformed``
   * - R3
     - With an 8,192-point prototype mirrored as h[j] = h[8191 - j], every mirrored tap is 1/128 sample off, which modulates the gain by a few parts in 1,000. A 16-bit weight of one minus the fraction fails at fraction zero.
     - critical
     - The prototype has 8,193 points symmetric about point 4,096, the mirrored address is 8,191 - j0, and the weight 65,536 - phi is a 17-bit operand.
     - ``unit_resampler``
   * - R4
     - With the phase error in whole ns and right-shift gains, the servo gains at most one LSB of frequency per ns of error, so it cannot pull in 100 ppm within 20 ms, and the fill loop would take minutes.
     - critical
     - Phase errors are carried in 2^-16 ns and saturated to 32 bits, the fill loop's shifts are signed, the frequency limit defaults to 1,000 ppm, and a resampled stream starts at equilibrium.
     - ``unit_servo_lock_time``, ``unit_servo_freq``, ``unit_rate_offset``, ``lock_time``, ``lock_time_minus``, ``fill_settle``
   * - R5
     - At a change of reference, a stream that was played by bypass had its tail at its read index, so the ingress could overwrite the 31 samples that the resampler needs behind the read position once the stream is resampled.
     - critical
     - The tail of every stream is its read position minus 31. The old reference converts in place only with 32 samples plus one packet ahead of it, and otherwise ramps down and repositions. A commit requires D of at least ``FILL_TARGET`` + 64 + ``PACKET_FRAMES``.
     - ``ref_switch``, ``ref_switch_ramp``, ``registers`` for the depth check
   * - R6
     - The RAMs start with random contents. A resampled stream that starts at index 5000 would read taps 4969 to 4999 from unwritten words for 31 outputs, and after a resynchronization the same taps would hold old audio.
     - critical
     - The ingress publishes a first valid index per stream and taps below it read as zero.
     - ``random_init``, ``discontinuity``
   * - R7
     - With 1 ms packets, updating the servo from the newest measurement on every 125 us tick integrates the same error eight times, which nearly removes the phase margin.
     - major
     - A tick runs the loop update only with a fresh measurement.
     - ``unit_servo_1ms``
   * - R8
     - Bring-up in the driver's order writes no commit, so every stream would stay disabled.
     - major
     - The 0-to-1 write of ``CTRL.ENABLE`` commits every stream and the reference select.
     - ``bringup``
   * - R9
     - A 22-bit coefficient and a 17-bit delta would fit one 39-bit macro word and save two coefficient macros.
     - minor
     - Not adopted, because the table is specified as 4,096 words of 40 bits.
     - none needed

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - A first valid index that stays where the stream started compares as ahead of the playout once the stream has run 2^31 samples, and every tap then reads zero with no error.
     - major
     - The ingress moves the first valid index along with the commit index, so it is never more than D behind it, and every comparison is a signed difference of nearby indices.
     - ``index_wrap``, ``overrun``
   * - S2
     - A talker that restarts its sample index at zero after an hour sends indices far behind the horizon. A plain late rule drops every packet for good.
     - major
     - An index more than D behind the next expected index resynchronizes the stream, whatever the horizon. Only indices within D behind it are dropped as late or stale.
     - ``discontinuity``
   * - S3
     - A stream that becomes the reference while it plays later than its timestamps has no future frame within half a frame of its queue head, so alignment would wait for ever.
     - major
     - While aligning, heads whose target lies before the frame being produced are discarded, so alignment takes the first timestamp that is still ahead.
     - ``ref_switch``, ``ref_switch_ramp``
   * - S4
     - ``wclk_i`` was declared asynchronous, yet the bit-clock side samples it as data. Cut constraints would leave that capture untimed, and a capture on the edge where ``wclk_i`` changes would make frames 511 or 513 bits long.
     - major
     - ``wclk_i`` changes on the falling edge of ``bclk_i``, is captured once on the rising edge by one flop shared by all ports, and is constrained with minimum and maximum input delays against ``bclk_i``. Only the path into the core synchronizer is asynchronous.
     - synthesis timing report (``make synth``)
