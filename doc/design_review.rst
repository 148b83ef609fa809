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

Faults found in the built block
-------------------------------

These faults were found in the block as built, by review of its behaviour and by the tests. Each was first written as a directed test and run on the design that had the fault.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - F1
     - Stream 1 plays on words 0 to 3,071. A commit moves stream 2 onto the same words and gives stream 1 a configuration that the check refuses. Stream 2 is accepted, stream 1 keeps its old partition, and both rings are live on the same words.
     - critical
     - A refused stream is stopped (its active enable goes low) and ``STATE.REFUSAL`` gives the reason. The enable commit checks the streams in order against those accepted before them, and ``COMMIT`` checks each named stream against every other stream's active configuration at its turn, so no two enabled partitions ever share a word.
     - ``commit_overlap``, ``commit_overlap_orders``, ``commit_random``, ``commit_turns``, assertion ``a_partitions_apart``
   * - F2
     - The fill loop regulated the fill at its own update, about 46.4 samples for a target of 48, while ``FILL`` and the fill figure were read after packet commits, 47.9 to 48.9.
     - major
     - One definition: the commit index minus the read position, sampled in the frame that records a measurement. The record carries it, the fill loop uses exactly that sample and ``FILL`` shows it.
     - ``unit_rate_fill_record``, ``unit_rate_fill_plus10``, ``unit_rate_fill_minus10``, ``fill_register``, ``fill_offset``
   * - F3
     - A second gap inside the first gap's ramp replaced the gap record, so the first gap's ramp was cut short and the level rose before the last gap.
     - major
     - A new gap merges into the recorded one while the playout has not passed the recorded end plus the ramp length.
     - ``double_gap``
   * - F4
     - At a ratio above one floor(x) can step over a timestamped index, and that timestamp was popped unused.
     - major
     - A resampled stream records a timestamp in the first frame in which floor(x) reaches or passes its index, with the overshoot in 34 bits. A timestamp passed in a group that already holds a record is dropped, so every timestamp gives a measurement only while timestamps are more than one group apart.
     - ``unit_rate_overshoot``, ``meas_count_plus1000``
   * - F5
     - An early word-clock edge lost a group, and the samples that followed left one group early until the servo realigned the reference.
     - major
     - The port starts a period only at a wrap of its count or at an edge 256 bit clocks or more after the last start. A nearer edge restarts or cuts the group in play, and the scheduler takes no measurement from a period of the wrong length.
     - ``wclk_short``, ``wclk_long``, ``missed_group``, ``lost_group_skip``
   * - F6
     - With 1 ms packets the lock count of 16 measurements alone took 16 ms.
     - major
     - Lock is qualified over 125 us ticks. The servo scales its gains to the number of ticks between measurements, and the integrator also holds while ``I + P`` lies beyond the limit, so the reset gains lock within 20 ms at 125 us and 1 ms packets.
     - ``unit_servo_lock_ticks``, ``unit_servo_lock_time_1ms``, ``lock_time_1ms``, ``lock_time_1ms_minus``
   * - F7
     - The jitter-buffer port's load at full load was only measured in a scratch bench.
     - minor
     - The budget is stated in the unit specification and a testbench monitor counts busy cycles per word-clock period.
     - ``full_load``
   * - F8
     - The time base pulsed ``edge_o`` after a core reset released with the word clock high, stamped the first rise after a reset up to half an increment late, and pulsed ``tick_o`` three cycles after the cycle that reaches the grid point.
     - major
     - The word-clock synchronizer and its last-sample flop reset high, so a word clock high at the release gives no edge until it has been sampled low. The advance is taken from the local time as it arrives, so the first rise is stamped with the first increment and the tick comes one cycle after the cycle that reaches the grid point, a latency the unit specification states.
     - ``unit_timebase_reset``, ``unit_timebase_random``, ``unit_timebase_tick``, ``unit_timebase_reset_low``
   * - F9
     - The fill sample of F2 was taken in the frame that records a measurement. A talker's commit index moves by whole packets, so the sample was a whole number of packets minus the overshoot, and the number flipped when a packet landed within a frame of the measurement. With 6-frame packets single ``FILL`` reads spread from 60 to 65 for a target of 64 while the mean was held.
     - major
     - Each stream holds the sample of the first frame prepared after its commit index moved, which is the fill just after the commit. A flag per stream is set by every step of the commit index. The ingress shows in ``pub_o[s].writing`` that a packet of the stream is still being written, and a preparation that reads the flag high takes no sample and leaves the flag set, so every sample holds whole packets. The record, the fill loop and ``FILL`` take the held sample, and the upper halves of the commit and first valid indices are read with their lower halves.
     - ``fill_arrival``, ``fill_arrival_edge``, ``fill_edge_sweep``, ``fill_edge_sweep_96k``, ``fill_offset_cross``, ``fill_settle``, assertions ``a_fill_move_due``, ``a_fill_idle_zero``, ``a_fill_retry_due``, ``a_fill_whole_packet`` and ``a_commit_moves_while_writing``

Review of the area plan
-----------------------

The plan to bring the block under 40,000 cells (unit specification, section Area plan) was reviewed against the requirements before the RTL changed.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - A1
     - Without snapshots a shadow write between a ``COMMIT`` and the copy lets an unchecked partition become active and overlap another stream.
     - critical
     - One work copy, loaded at the start of each stream's 12-cycle turn. The check and the copy use it, and the interface states which shadow writes a turn sees.
     - ``commit_turns``, assertion ``a_partitions_apart``
   * - A2
     - A stream refused in the enable commit kept an old enabled partition that a stream accepted earlier in the same commit overlaps.
     - critical
     - A refused stream is stopped (fault F1).
     - ``commit_overlap``, ``commit_overlap_orders``, ``commit_random``
   * - A3
     - Per-stream state written back at the end of a visit would lose a restart, resynchronization or realignment pulse that arrives during the visit.
     - critical
     - The playout was not moved onto one time-shared datapath, so no such write-back exists. The plan's paragraph on pending flags binds any later change.
     - none needed for the built design
   * - A4
     - A rate estimator measurement read at its start and written back 280 cycles later would lose a time step that sets the first flag in between.
     - major
     - A step during a measurement is held as a pending flag and applied at the write-back.
     - ``unit_rate_random``, which steps local time at random points against the model, and ``time_step``
   * - A5
     - The port configuration crossing as one word on one flag could be captured torn.
     - major
     - Only the enable crosses through a synchronizer. Rate and channel count are taken at the period start that enables the port, and the scheduler changes them only while the port is disabled, holding it disabled for two periods around a change.
     - ``mixed_rates``, ``commit_random``
   * - A6
     - The named port changes could not reach the port budget, since the FIFO flops with their hold multiplexers dominate.
     - major
     - Each FIFO entry is written through a clock gate behind the ``bmcr_clock_gate`` wrapper. The four ports went from 7,720 to about 3,900 cells.
     - ``make synth``
   * - A7
     - The top-level budget was below the floor set by the flops that leave their units.
     - major
     - Accepted as a budget risk. The top level holds about 3,700 cells.
     - ``make synth``
   * - A8
     - A time-shared playout visit with no bound could starve other ports at 96 and 192 kHz.
     - major
     - Not applicable to the built design, which keeps one playout controller per stream.
     - none needed for the built design
   * - A9
     - A pending counter increment served after a clear of the same counter would count an event that came before the clear.
     - minor
     - A clear drops the pending increments of earlier events and keeps one from its own cycle.
     - ``registers``, ``back_to_back_events``
   * - A10
     - The port budget paragraph counted 64 resampled outputs and 64 bypass reads at once and claimed a bound that a burst can break.
     - minor
     - The paragraph gives 3,152 busy cycles at steady full load, 4,224 as the mean bound, and the per-job bound of 128 issue cycles.
     - ``full_load``
   * - A11
     - The budget table's totals did not add up.
     - minor
     - Corrected.
     - none needed

Review of the changes made for area and for the faults above
------------------------------------------------------------

The period rule of the codec ports, the clock gates of the ports and the register unit, and the measurement and fill rules were reviewed against the requirements once they were specified.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - C1
     - The interface stated the period rule once from bit 0 and once from the previous edge, 2 bit clocks apart, so edges at 24, 25, 256, 257 and 513 bit clocks had two outcomes.
     - major
     - The rule is stated once, in terms of the bit clocks P since the previous edge, and the framer matches it at every bound. An edge exactly 256 bit clocks after a wrap cuts the period, because an edge 256 bit clocks early followed by a missing edge otherwise started three periods where the old grid has two, and the reference then played one group early until the servo realigned it.
     - ``period_bounds``
   * - C2
     - An edge one bit clock late restarted the period right after a wrap had sent bit 0, so the frame sync was high on two adjacent bits.
     - major
     - An edge one or two bit clocks after a wrap holds the last bit instead of sending bit 0 again.
     - ``wclk_late_one``
   * - C3
     - The rate estimator takes the frame period when a measurement starts, up to 300 cycles after the report, so a glitch edge in between gives a wrong frame period for the overshoot.
     - minor
     - Each measurement record carries the period that ended at its report's edge, and the estimator forms the frame period from it with the stream's rate taken when the measurement arrives, so an edge between the report and the start of the measurement changes nothing.
     - ``unit_rate_period_held``, ``glitch_period``
   * - C4
     - A ``FREQ_LIMIT`` above about 3,906 ppm lets the servo drive the word clock so far that no period passes the scheduler's check, and no measurement returns.
     - minor
     - Fixed. ``FREQ_LIMIT`` acts and reads as at most 0x00F0_0000 (about 3,662 ppm), at which a word clock from a synthesizer up to 100 ppm off still passes the period check, one core cycle of timestamp error included.
     - ``freq_limit_max``, ``freq_limit_max_minus``
   * - C5
     - A run-time commit that changes the channel count or rate of a playing stream would never reach the port, which takes them only at the period start that enables it.
     - major
     - No fault in the design: the scheduler disables the port for two periods around every change of rate or channel count and then enables it with the new values.
     - ``commit_random``, ``mixed_rates``
   * - C6
     - An APB write whose setup phase falls before a core reset and whose access phase follows it could be lost or hang ``pready``.
     - major
     - No change needed: the register unit captures a transfer in any cycle in which ``psel`` is high and nothing is held, and the interface now says so.
     - ``apb_reset_access``
   * - C7
     - The register unit used a clock gate of its own, outside the wrappers and without the platform's cell.
     - minor
     - Both units use ``bmcr_clock_gate``, which synthesis maps to the platform's integrated clock gate, and the gate is held open while its domain is in reset.
     - ``make synth``, ``bringup_random``
   * - C8
     - The servo's lock runs survived a change of reference, a realignment and holdover, so a switch between talkers 200 ppm apart could lock on the first good error and then exceed 100 ns while locked.
     - major
     - Holdover, a change of reference and a realignment end both lock runs, so a lock after any of them needs a full good run on the new timing.
     - ``unit_servo_lock_ticks`` (holdover), ``unit_servo_realign``, ``unit_servo_enable``, ``unit_servo_random`` and ``unit_servo_ref_change`` (change of reference), ``ref_switch_200ppm``, ``ref_change_lock_drop``
   * - C9
     - A measurement record made before a change of reference and reported after it has no defined output.
     - major
     - A record keeps the role its stream had when it was made, and its measurement is sent only if the stream still has that role when the measurement is finished. Otherwise it is dropped and counted nowhere (the unit specification, Measurement records).
     - ``unit_sched_meas_role``, ``ref_switch_records``
   * - C10
     - ``FILL`` takes its sample when the record is made, so it runs one period ahead of the fill loop and shows a sample the loop never uses when the group is then missed.
     - minor
     - Stated, not changed, to keep the scheduler's area, and since replaced by F9: ``FILL`` now shows the held sample, which can be newer than the sample of the last measurement.
     - ``fill_arrival``, ``fill_settle``
   * - C11
     - The interface gave the nominal frame period for departures while the scheduler uses the measured period divided by the frames of a group.
     - minor
     - The interface now gives the measured period.
     - none needed

Review of the whole-packet fill sample
--------------------------------------

The writing flag of the ingress and its use by the scheduler (unit specification, sections Ingress and Scheduler, Fill) were reviewed by reading the RTL against the requirements. Each fix below is given as the design now has it, and the whole index that took the place of the retry was reviewed again (next section). The review found no way for a sample to be taken from a packet that is only part written, including starts, resynchronizations, gaps, overrun cuts, malformed and dropped packets, back-to-back packets and a stalled beat FIFO.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - W1
     - A stream started at a group boundary took ``x = commit_index - fill_target`` from a commit index part way through a packet, so its fill began above the target by the frames still to come, for the fill loop to remove.
     - major
     - A stream starts at ``x = whole_index - fill_target``, from the commit index after its latest whole packet, which the ingress publishes.
     - ``paced_source_start``
   * - W2
     - The flag could fall in the middle of a packet if the beat FIFO ran empty, and no check would see it, because the fill tests send beats without gaps.
     - major
     - No change needed: the flag holds while the packet has beats to come. Assertion ``a_writing_held`` and the ingress proof's property that no write follows the fall of the flag now check it.
     - ``a_writing_held``, ``make formal`` (ingress, bounded)
   * - W3
     - The retry term at the grant of a preparation could never be true, since a preparation ends before the next one is granted.
     - minor
     - Removed. The retry itself is gone, since a preparation inside a packet's writes now reads the whole index.
     - none needed
   * - W4
     - A source whose writes of one stream cover every preparation defers the sample without bound, and records made before a stream's first sample carry a fill of zero. Such a source also keeps the stream from starting, because a start waited for a boundary outside a packet's writes.
     - major
     - The start and the sample take the whole index, so neither depends on the pace of the source, and the first frame a stream prepares takes its sample.
     - ``paced_source_start``, ``paced_reference_start``
   * - W5
     - ``a_commit_read_once`` and ``a_fill_whole_packet`` restate the capture of the indices, so they fail only if that capture is changed.
     - minor
     - Kept. ``fill_edge_sweep`` checks from the ports that each packet gives one whole sample after its last commit move, and the ingress proof checks that the whole index holds through a packet's writes.
     - ``fill_edge_sweep``, ``fill_edge_sweep_96k``

Review of the whole-index start and the announcement during a bit-clock reset
------------------------------------------------------------------------------

The whole index of the ingress, its use for the start, the fill sample and the look-ahead of the old reference, and the announcement of a change of reference in a port's bit-clock reset (unit specification, sections Ingress, Playout, Realignment and change of reference, and Fill) were reviewed by reading the RTL against the requirements and by probes in the simulator. Back-to-back packets of one stream and of two, starts and resynchronizations with packets in flight, a restart during a packet, overrun cuts, incomplete last frames, gaps, dropped packets, a packet longer than the ring while the stream waits, a bit-clock reset during a packet, the reference's start into aligning and a second change of reference within one bit-clock reset were worked through and found to behave as specified. The change adds 489 cells in synthesis (39,524 against 39,035).

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - X1
     - The old reference's test for going on in place took the fill, which is the whole index minus the read index, instead of the commit index. During a packet's writes the whole index trails the commit index by the frames already committed, so an 8-channel reference whose packets were paced over 86 us ramped down and restarted in three of four changes where 41 samples lay ahead against the 38 required.
     - major
     - The test takes the commit index minus the read index that the preparation holds.
     - ``look_ahead_paced_switch``
   * - X2
     - ``a_whole_is_commit`` and its proof property could not fail, since the whole index is selected by the writing flag itself, and the ingress proof never reaches a packet that is not a start, so a whole index one above the decided commit index passed it.
     - minor
     - Replaced by ``a_whole_at_rise`` and ``p_ingress_whole_at_rise``: a packet's writes begin with the whole index at the commit index of the cycle before. A proof of depth 44, deep enough for a second packet, was run with that fault planted and had reached step 32 with no verdict after 15 minutes, so the case is checked in the simulator, as the verification document states.
     - ``a_whole_at_rise``, ``a_whole_moves_at_end``
   * - X3
     - The unit specification still gave the start at the commit index in the list of stale heads, claimed that the fill sample does not depend on the pace of a packet's beats, bounded a late sample by a group instead of a frame's advance, and did not list the whole index among the ingress ports.
     - minor
     - Corrected. A paced packet is whole only after its last beat, so its sample is taken later and lies lower by the read position's advance over that time.
     - none needed
   * - X4
     - A playing stream whose resynchronization packet is decided can take one sample of the new first index minus its old read position before it returns to waiting, so ``FILL`` can show that value for up to about a frame.
     - minor
     - Not changed. No record carries the value, because the resynchronization discards the stream's timestamps. Listed in the known issues.
     - none

