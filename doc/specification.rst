Beatrice-MCR unit specification
===============================

This document specifies the units of Beatrice-MCR and the signals between them. What is seen at the block's ports and registers is specified in the Beatrice-MCR interface, which takes precedence. Shared types, widths and the configuration struct ``bmcr_cfg_t`` are defined in ``bmcr_pkg``.

Block structure
---------------

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - clock
     - job
   * - top level
     - ``bmcr_top``
     - both
     - reset synchronizers, unit instances joined by name, the bit-clock framer
   * - ingress
     - ``bmcr_ingress``
     - core
     - AXI4-Stream packets into the rings, timestamp extension and checks, commit and first valid indices, the timestamp store
   * - time base
     - ``bmcr_timebase``
     - core
     - registered local time, time steps, word-clock edge timestamps and period, 125 us tick
   * - scheduler
     - ``bmcr_sched``
     - core
     - playout of every stream, group production for the ports, reference alignment, measurement records, the jitter-buffer RAM and its arbiter
   * - resampler
     - ``bmcr_resampler``
     - core
     - the polyphase MAC with the only two multipliers, the coefficient RAM, product jobs
   * - codec port
     - ``bmcr_codec_port``
     - both
     - asynchronous FIFO and TDM serializer of one port
   * - framer
     - ``bmcr_tdm_framer``
     - bit clock
     - word-clock capture and the bit count shared by the four ports
   * - registers
     - ``bmcr_regs``
     - core
     - APB4 slave, shadow and active configuration, commit checks, status, counters and interrupts
   * - media clock servo
     - ``bmcr_servo``
     - core
     - PI loop from reference phase errors to the frequency word, lock, holdover, realignment requests
   * - rate estimator
     - ``bmcr_rate_est``
     - core
     - per-stream timestamp and fill loops giving the resampling ratio
   * - loop arithmetic
     - ``bmcr_loop_alu``, ``bmcr_lock_runs``
     - core
     - carry-select adder, bound comparator and error saturation, and the lock runs, one instance of each in the servo and in the rate estimator
   * - wrappers
     - ``bmcr_sync``, ``bmcr_reset_sync``, ``bmcr_sp_ram``, ``bmcr_async_fifo``, ``bmcr_clock_gate``
     - any
     - two-flop synchronizer, reset synchronizer, single-port RAM, asynchronous FIFO, clock gate


Conventions
-----------

Sample indices are 32 bits and wrap. Every comparison of two indices is made on their signed 32-bit difference. Times inside the block are ``bmcr_time_t``, the low 48 bits of ns followed by 16 fraction bits, and differences are taken modulo 2^64 of that unit. A pulse is high for one core cycle. Per-stream signals are arrays indexed by stream.

The commit index of a stream is the index one past its newest complete frame, so every sample with a smaller index is in the ring, as received or as zero. The ring of channel c of a stream starts at buffer word ``base + c * D`` and index n of that channel sits at ring offset (slot) ``(n - n0 + s0) mod D`` for the anchor n0 and slot s0 chosen when the stream started. No unit computes that product or modulo. Each walks slots by conditional subtraction and channels by adding D.

Jitter-buffer RAM
-----------------

The jitter buffer is one ``bmcr_sp_ram`` of 12,288 words of 24 bits, instantiated in the scheduler. The RAM returns read data on the cycle after the request, and only in that cycle. The arbiter grants one request a cycle, in this order:

#. reference bypass reads of the scheduler,
#. ingress data writes and resampler tap reads, alternating when both wait,
#. ingress zero-fill writes.

A grant is combinational from the requests of the same cycle. A requester must not make its valid depend on its ready. Read data goes to every reader on ``jb_rdata`` and each reader knows whether the previous cycle's grant was its own.

Area plan
---------

The block must stay under 40,000 standard cells outside the SRAM macros. The plan below sets a budget for each unit that sums to at most 37,000, so that the buffers and repair added in layout do not take the block over. Every unit keeps its behaviour at the ports and registers unless a section below says otherwise. The core clock keeps non-negative slack at the slow corner, both in synthesis and in its estimate of the layout, and the block keeps exactly two multipliers.

Before the plan, ``make synth`` gave 50,583 cells. About 2,100 of the 2,962 cells that the report puts at the top level are inverters on the outputs of flops whose value leaves their unit, because the ASAP7 flops have an inverted output only. The rest are the read multiplexers of values that cross unit boundaries. Both shrink only where the ports between units narrow, for example where per-stream values are read through a stream select once per visit instead of in parallel.

Per-stream state that moves into a register array is read at the start of a visit and written back at its end. A pulse that concerns the stream (restart, resynchronization, realignment, change of reference, time step) and arrives during the visit is held as a pending flag outside the array until the next visit consumes it, so that the write-back never loses it.

.. list-table::
   :header-rows: 1

   * - unit
     - cells before
     - change as built
     - budget
     - after
   * - registers
     - 7,959
     - One shadow and one active copy of each stream field, and one work copy for the commit in place of the four snapshots. The commit check runs in 12-cycle turns on one accumulator and one comparator pair. The twelve event counters sit in one array with one shared saturating incrementer and a pending flag per counter. Reads are selected from the captured address in the access phase with no read data register. Every byte lane, counter and configuration copy is written through its own clock gate instead of a load multiplexer per bit.
     - 4,000
     - 3,220
   * - ingress, with the beat FIFO and timestamp store
     - 8,101
     - One copy of the base, ring depth and channel count for the packet in progress, the rest read from the active configuration. The per-stream index state is written only from the packet's write index and header, with no incrementer or comparator per stream, and every timestamp push goes through the store's RAM. Each beat FIFO entry is written through a clock gate. Gating the gap records as well saves about 500 cells more, but then left the core clock 21 ps short in one build, so they keep their multiplexers.
     - 5,600
     - 5,551
   * - scheduler
     - 9,873
     - The fill and the look-ahead come from the shared frame preparation and duplicate registers are gone, but the one time-shared playout datapath was not built: the four playout controllers remain, with 397 registers each. The fill and its whole index, the wider overshoot of the measurement records, the latched partition and the checks of edge and period were added.
     - 6,000
     - 11,166
   * - codec ports, four
     - 7,720
     - The frame and slot decode moves into the framer. Only the enable crosses into the bit-clock domain through a synchronizer, and rate and channel count are taken at the period start that enables the port. A slot's sample is sent straight from the FIFO head, each FIFO side registers only its Gray pointer, and each FIFO entry is written through a clock gate.
     - 6,000
     - 4,255
   * - rate estimator
     - 6,218
     - Three measurement slots instead of four, U and O kept modulo 2^48, the frame period kept with each measurement, and every width cut to what the loop arithmetic needs. The loop state of each stream is written through seven clock gates.
     - 4,400
     - 4,276
   * - resampler
     - 3,424
     - unchanged
     - 3,450
     - 3,350
   * - servo
     - 2,181
     - Lock qualified over elapsed ticks, and the adder and comparator selects registered with a carry-select adder for timing.
     - 2,300
     - 2,406
   * - time base
     - 2,104
     - The tick grid kept modulo 2^36 units, the upper halves of local time compared as they arrive, and no copy of the latency or of the step window.
     - 1,900
     - 1,418
   * - framer and reset synchronizers
     - 44
     - takes the shared frame and slot decode
     - 150
     - 69
   * - top level
     - 2,962
     - follows from the registers that leave each unit
     - 2,300
     - 3,813
   * - total
     - 50,583
     -
     - 36,100
     - 39,524

The figures after the changes come from one ``make synth`` of the whole block, and the synthesis optimizes across units, so a unit's figure can move by a few percent from build to build. The block is under 40,000 cells, with 208 integrated clock gates, but the plan's total of 36,100 is missed by 3,424, mainly in the scheduler, whose time-shared playout was not built and which now also holds each stream's fill sample and its whole index. The core clock is met with 53.0 ps in synthesis with ideal clocks and with 4 ps in the layout estimate.

The unit figures before the plan add up to 50,586, three more than the report's total, because the report counts some cells twice at unit boundaries.

Jitter-buffer port budget
-------------------------

At steady full load, 64 channels at 48 kHz of which 48 are resampled, the jitter-buffer port is busy for 3,152 of the 8,000 core cycles of a word-clock period: 64 tap reads for each of the 48 resampled outputs, one write for each of the 64 received samples and one read for each of the 16 bypass outputs. Averaged over a run at full load the port is busy for at most 4,224 cycles a period (53 %), the figure for 64 resampled outputs. A single period with a burst of packets can be busier, up to every cycle, because one packet of up to 255 frames is written within it. Deadlines hold because a job takes at most 128 issue cycles when writes and taps alternate, so the resampler finishes a period's 48 jobs within 6,144 cycles and the 16 bypass reads fit in what remains of the 8,000. Zero-fill writes after a gap use only idle cycles. Busy cycles are counted per word-clock period, from one rising edge of the synchronized word clock to the next.

Ingress
-------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``axis_req_i``, ``axis_rsp_o``
     - in, out
     - type parameters
     - AXI4-Stream ingress
   * - ``now_ns_i``
     - in
     - 64 bits
     - integer ns of registered local time
   * - ``step_i``
     - in
     - pulse
     - time step: discard every queued timestamp
   * - ``global_ctl_i``, ``stream_ctl_i``
     - in
     - ``bmcr_global_ctl_t``, ``bmcr_stream_ctl_t [4]``
     - active configuration
   * - ``restart_i``
     - in
     - 4 pulses
     - stream committed: restart it at the next packet boundary
   * - ``play_i``
     - in
     - ``bmcr_play_pub_t [4]``
     - tail and horizon from the scheduler
   * - ``pub_o``
     - out
     - ``bmcr_ingress_pub_t [4]``
     - commit index and slot, first valid index, gap record, packet being written, commit index after the latest whole packet
   * - ``resync_o``
     - out
     - 4 pulses
     - the stream started or resynchronized, with ``pub_o`` already showing the new anchor
   * - ``jb_wr_valid_o``, ``jb_wr_o``, ``jb_wr_ready_i``
     - out, out, in
     - ``bmcr_jb_wr_t``
     - jitter-buffer writes, ``fill`` set for zero-fill
   * - ``ts_head_valid_o``, ``ts_head_o``, ``ts_pop_i``
     - out, out, in
     - ``bmcr_ts_entry_t [4]``
     - head of each stream's timestamp queue and its pop
   * - ``evt_o``
     - out
     - ``bmcr_ingress_evt_t [4]``
     - event pulses

Behaviour
~~~~~~~~~

Beats enter a holding FIFO of eight entries and the first beat's sideband a header register, so ``tready`` stays high while the RAM port is busy. The header keeps the presentation time as its difference to the arrival time. When the header is taken, the ingress copies the base, ring depth and channel count of the packet's stream from ``stream_ctl_i`` and reads its ``LATENCY`` there, and the packet is written under that copy. The first beat is classified by the rules of the interface. The horizon and tail come from ``play_i``. While ``play_i[s].valid`` is low, no packet is late by index and the overrun test is not made, so the newest audio overwrites the oldest while the playout aligns. The first valid index still follows the commit index.

Sample b of a packet has channel ``b mod C``. The write address starts at ``base + slot`` for each frame and moves by D per channel. After the write grant of a frame's last beat the commit index moves by one and the commit slot moves by one with wrap at D. ``pub_o`` shows the new values on the next cycle.

``pub_o[s].writing`` is high while a packet of stream s is being written. It rises in the cycle in which the packet's first jitter-buffer write (zero-fill or sample) is presented, or for a start or resynchronization in the cycle in which the commit index shows the packet's first index. It falls in the cycle after the last write of the packet is granted, which is the cycle in which the commit index shows its last move for the packet, so the commit index never moves again for a packet once the flag is low. An incomplete last frame of a malformed packet is written and holds the flag for its own writes. After an overrun cut the flag falls once the writes before the cut are granted. A dropped packet never raises it, and it is low through reset and a restart. The ingress writes one packet at a time, so one flag and the packet's stream number make up the four outputs.

``pub_o[s].whole_index`` is the commit index after the stream's latest whole packet. It equals the commit index while ``writing`` is low, and while it is high it holds the commit index that the stream had when the packet was decided, which for a start or resynchronization is the packet's first index. It therefore moves only when ``writing`` falls, to the commit index that the packet leaves, or to the first index of a start, and never with the pace at which the source sends a packet's beats. ``pub_o[s].whole_valid`` is high while the stream is active and is not writing the packet of its start or resynchronization, so it rises once the stream holds a whole packet.

A start or resynchronization sets the commit index and first valid index to the packet's first index and the commit slot to zero, clears the gap record, discards that stream's queued timestamps and pulses ``resync_o``. The first valid index then follows the commit index so that ``commit_index - first_valid`` never exceeds D. This keeps every index comparison of the playout within 2^31.

A gap writes zero to indices e to ``first_index`` - 1 of every channel with ``fill`` set, before the packet's own samples, and records ``gap_start = e`` and ``gap_end = first_index`` in ``pub_o``. The commit index moves over the gap frame by frame.

Each stream keeps one gap record, and the playout mutes around it. A second gap that arrives while the playout still ramps around the first must not shorten that ramp, so a new gap merges into a valid record until the playout has passed the record's end plus the 24-frame ramp. A merge keeps ``gap_start`` and sets ``gap_end`` to the new packet's first index. Otherwise the new gap replaces the record. The read position of the playout is ``play_i[s].tail + 31``, which is the read index of the reference and floor(x) of a resampled stream. The playout has passed the ramp when ``tail + 31 - (gap_end + 24)``, taken as a signed 32-bit difference, is zero or more, with the tail captured when the first beat is classified. The audio received between two merged gaps is muted with them, and the ramp back to full level starts after the last gap.

The special cases have these outcomes:

* While ``play_i[s].valid`` is low, and after a start or resynchronization until the scheduler has dropped ``play_i[s].valid`` once, the playout has passed nothing. Every gap then merges into a valid record, and a stream that starts playing inside the merged record stays silent up to its end.
* A start, a resynchronization and a restart clear the record, so the next gap is recorded on its own.
* A gap that starts exactly at the recorded ``gap_end`` extends the record, so the two read as one gap. This happens when the packet that ended the first gap committed no frame, for example a malformed packet shorter than one frame.
* With the read position exactly at ``gap_end + 24`` the ramp is complete, and a new gap replaces the record.
* A decided packet of a playing stream whose playout has passed the ramp clears ``gap_valid``. No mute target changes, because the read position is already beyond ``gap_end``, and a record is never compared with a read position more than 2^31 away.

The overrun test of frame n is ``n - tail >= D``. A packet cut by overrun commits the frames before the cut. A packet whose beat count is not a multiple of C reports ``MALFORMED`` and discards its incomplete last frame. Only one event of each kind is reported per packet.

The timestamp of an accepted packet is held until ``tlast``. If its first frame was committed, the entry ``{first_index[15:0], due[47:0]}`` is pushed into the stream's queue, or dropped if the queue holds 32 entries. The store is one ``bmcr_sp_ram`` of 128 x 64 bits with 32 entries per stream. The ingress keeps a copy of each queue's head in flops so that ``ts_head_o`` is always valid, and refills it from the RAM after a pop. Every push is written to the RAM, and an empty queue takes the entry as its head through the refill that follows. ``ts_pop_i`` removes the head, and it is never raised for an empty queue. The next head is shown within four cycles of a pop. A step, a restart and a resynchronization empty the queues they concern.

A restart takes effect when no packet of the stream is in progress. The stream then has no data and ``pub_o[s].active`` is low. ``restart_i[s]`` pulses in the first cycle in which ``stream_ctl_i[s]`` shows the new configuration, and the active configuration changes at no other time. A restart that arrives in the cycle in which a packet of the stream is taken applies first, so that packet starts the stream under the new configuration.

Each entry of the beat FIFO is written through its own clock gate (``bmcr_clock_gate``, section Wrappers) instead of a hold multiplexer per bit. The gate is enabled by a push to that entry, which is formed from ``tvalid``, flops and the write pointer. It settles within half a cycle because the input delay of ``tvalid`` is 30 % of the cycle. The per-stream index state keeps its load multiplexers. The enables of the commit index, commit slot and first valid index follow the write grant of the jitter-buffer port, which settles after half a cycle. The timestamp heads need no gate, because the multiplexer that shows a returning head also holds the copy.

Time base
---------

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``time_i``
     - in
     - 80 bits
     - local time
   * - ``wclk_i``
     - in
     - asynchronous
     - word clock, synchronized inside by ``bmcr_sync``
   * - ``now_o``
     - out
     - 80 bits
     - ``time_i`` registered
   * - ``step_o``
     - out
     - pulse
     - time step
   * - ``edge_o``, ``edge_time_o``
     - out
     - pulse, ``bmcr_time_t``
     - rising word-clock edge and its timestamp
   * - ``period_o``, ``period_valid_o``
     - out
     - 32 bits, level
     - difference of the last two edge timestamps, 2^-16 ns
   * - ``tick_o``
     - out
     - pulse
     - servo tick every 125,000 ns

The increment is the last advance of local time that was not a step. An advance that is negative, or differs from the increment by more than one sixteenth of it, is a step. An advance of 2^24 units (256 ns) or more is also a step, because only the low 24 bits of the advance are subtracted, and the increment of the core clock, about 2.6 ns, lies far below that. A step pulses ``step_o``, leaves the increment unchanged, invalidates the period until two more edges have been timestamped, and re-anchors the tick grid. The first advance after reset sets the increment and is never a step. ``edge_time_o`` and ``period_o`` hold their values from one edge pulse to the next.

The local time source is a register on the core clock, so ``time_i`` holds the local time of the rising clock edge that last wrote it, and ``now_o`` presents that value one cycle later. The advance into ``now_o`` is formed from ``time_i`` and ``now_o`` as the new time arrives and is judged in the next cycle, so ``step_o`` pulses in the cycle after the stepped time is registered.

A rising edge of the synchronized word clock is timestamped with the registered local time of the cycle in which the edge is detected, minus the mean latency from the pin to that cycle. The latency is L + 1/2 increments, where L is the number of whole cycles strictly between the synchronizer's first flop and the detection cycle, and it is formed by shifts and adds of the increment. The synchronizer and the last sample reset high, so a word clock that is high when a core reset is released gives no edge until it has been sampled low. The first advance after reset is judged before any edge can be detected, so the first edge is stamped with that increment.

The tick grid is anchored at the first local time after reset or after a step, and ``tick_o`` pulses in the cycle after the first cycle whose registered local time (``now_o``) has reached the next grid point, which then moves on by 125,000 ns. The cycle of latency is fixed. A tick must not fall on a stepped time, and the step decision on a sample can only be made in the cycle in which that sample is registered, because ``time_i`` arrives late in the cycle and the window comparison follows the subtraction. The servo uses the tick only to pace its updates and never as a time, so the latency adds nothing to its phase error. Because the next grid point never lies more than about one tick from local time, the grid and the samples it is compared with are kept modulo 2^36 of the time unit (about 1.05 ms), and the comparison is made on the sign of their 36-bit difference.

Scheduler
---------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``global_ctl_i``, ``stream_ctl_i``, ``restart_i``
     - in
     - as the ingress
     - active configuration and restart pulses
   * - ``pub_i``, ``resync_i``
     - in
     - from the ingress
     - per-stream indices and the flag of a packet being written
   * - ``play_o``
     - out
     - ``bmcr_play_pub_t [4]``
     - tail and horizon
   * - ``ts_head_valid_i``, ``ts_head_i``, ``ts_pop_o``
     - in, in, out
     - from the ingress
     - timestamp queues
   * - ``edge_i``, ``edge_time_i``, ``period_i``, ``period_valid_i``
     - in
     - from the time base
     - word-clock edges
   * - ``ratio_i``
     - in
     - ``logic [33:0] [4]``
     - resampling ratio of each stream, unsigned with 32 fraction bits
   * - ``jb_wr_valid_i``, ``jb_wr_i``, ``jb_wr_ready_o``
     - in, in, out
     - ``bmcr_jb_wr_t``
     - ingress writes
   * - ``tap_rd_valid_i``, ``tap_rd_addr_i``, ``tap_rd_ready_o``
     - in, in, out
     - 14-bit address
     - resampler tap reads
   * - ``jb_rdata_o``
     - out
     - 24 bits
     - RAM read data, one cycle after a read grant
   * - ``job_valid_o``, ``job_o``, ``job_ready_i``
     - out, out, in
     - ``bmcr_job_t``
     - resampler jobs
   * - ``result_valid_i``, ``result_i``
     - in
     - ``bmcr_job_result_t``
     - resampler outputs, in job order
   * - ``port_ctl_o``
     - out
     - ``bmcr_port_ctl_t [4]``
     - port configuration
   * - ``port_live_i``
     - in
     - 4 levels
     - the port's bit-clock side is out of reset
   * - ``push_o``, ``entry_o``, ``space_i``
     - out, out, in
     - ``bmcr_fifo_entry_t [4]``, 5 bits
     - port FIFO writes and free entries
   * - ``report_valid_i``, ``report_i``
     - in
     - ``bmcr_group_report_t [4]``
     - group reports
   * - ``ref_meas_valid_o``, ``ref_meas_o``
     - out
     - ``bmcr_meas_t``
     - reference measurement
   * - ``rate_meas_valid_o``, ``rate_meas_o``
     - out
     - ``bmcr_meas_t``
     - resampled stream measurement
   * - ``status_o``, ``evt_o``
     - out
     - ``bmcr_stream_status_t [4]``, ``bmcr_sched_evt_t [4]``
     - status and event pulses
   * - ``realign_i``
     - in
     - pulse
     - from the servo: align the reference again
   * - ``ref_change_o``
     - out
     - pulse
     - a new reference has been selected

Groups
~~~~~~

A port's group holds F = R / 48 kHz frames of C samples in slot order. Its first entry has ``group_start`` set and every entry carries the group's 2-bit tag. A port reports every period start (see Codec port and framer) while it is enabled through ``port_ctl_o[s].enable`` and its bit-clock side is out of reset (``port_live_i[s]``), with the tag t that it started or missed. On each report the scheduler produces the group with tag t + 1 for that port. If group t is still being produced when a missed report for t arrives, its remaining frames are skipped (the read position moves on without producing them) and group t + 1 is started. Entries of a skipped group that are already in the FIFO are discarded by the port.

The scheduler writes an entry only when the port FIFO has room for it, counting entries whose results are still in flight. Ports are served round robin, one entry a cycle at most. A port's entries reach its FIFO in order, so a port never has bypass reads and resampler jobs in flight at once.

``port_ctl_o[s].enable`` follows the stream's enable and the global enable. Rate and channel count change only while the port is disabled, and the port stays disabled for at least two word-clock periods around a change, counted in word-clock edges seen by the core. The first enable after reset counts as a change, so after reset a port stays disabled until the core has seen two edges. A port whose rate a ``COMMIT`` changes plays at the new rate from the fifth period start after the commit at the latest.

Playout
~~~~~~~

Each stream is in one of the states of ``bmcr_stream_state_e``:

.. list-table::
   :header-rows: 1

   * - state
     - entered
     - produces
   * - disabled
     - reset, global or stream enable low, and held until its port's bit-clock side is out of reset
     - nothing, the port is disabled
   * - waiting
     - enabled, restart, ``resync_i``, or a reset of its port's bit-clock side
     - zero groups until ``pub_i[s].whole_valid``
   * - aligning
     - the reference stream has data
     - zero groups until a frame meets the alignment rule
   * - playing
     - alignment (reference) or data (resampled)
     - samples
   * - muted
     - reserved for holdover
     - zero groups

The playout takes a stream's partition (base and D) when the stream is enabled and when it takes a restart, both between groups, and keeps it until the next of these. The ingress takes a new partition at its own packet boundary, so a frame reads the ring only while its stream plays and ``pub_i[s].active`` is high. Otherwise the frame plays zero.

The reference stream is ``global_ctl_i.ref_select``. Its read index i advances by one per frame. Sample i of channel c is read from the ring when ``first_valid <= i < commit_index``. It is zero without a flag below the first valid index, and zero with ``UNDERRUN`` at or above the commit index.

A resampled stream has a read position x with 32 fraction bits. It starts at the first group boundary at which ``pub_i[s].whole_valid`` is high, at ``x = whole_index - fill_target`` with a zero fraction, so that the start never takes a commit index part way through a packet and never waits for a boundary outside a packet's writes. It advances by ``ratio_i[s]`` once per frame after that frame's jobs are issued. The job of channel c has ``start_slot`` at the slot of floor(x) - 31, ``ring_base = base + c * D``, and taps k from ``first_tap`` to ``end_tap - 1`` valid, where tap k reads index floor(x) - 31 + k. A tap below the first valid index is zero without a flag, and a tap at or above the commit index is zero with ``UNDERRUN``.

The tail is the read index (reference) or floor(x) (resampled) minus 31, taken after the advance for the last produced frame. The horizon is i for the reference and floor(x) + 32 for a resampled stream, at the same point. ``play_o[s].valid`` is high while the stream is playing.

Mute ramps
~~~~~~~~~~

Each stream has a mute shift from 0 (full level) to 24 (silent) that moves by one step per frame towards its target. The shift steps before the frame's samples are scaled. A sample leaves as ``sample >>> shift`` (arithmetic), or zero at 24. The target is 24 while the stream is not playing and for frames whose read position n (i or floor(x)) lies in ``[gap_start - 24, gap_end)`` of the current gap record, and 0 otherwise. A stream enters playing with the shift at 24, so it ramps up over 24 frames.

Reference alignment
~~~~~~~~~~~~~~~~~~~

When the scheduler produces group t + 1 after the report of group t, the departure of frame f of the new group is predicted as ``E_t + P + f * P / F``, where E_t is the timestamp of the edge that the report belongs to and P the measured period. The report of an edge always reaches the core after the time base's edge pulse for the same edge.

While the reference aligns, its timestamp queue head gives an index h (extended to 32 bits against the commit index) and a target ``T = due + CODEC_LATENCY``. For each frame of a group being produced:

* a head with T earlier than the frame's departure minus half a frame period is popped and discarded,
* a head with T within half a frame period of the departure starts playing: the frame plays index h, the read index follows from it, and the state becomes playing,
* otherwise the frame plays zero and the playout waits.

A queue that holds no head leaves the frame zero. Discarding stale heads means that a stream whose timestamps are all in the past waits for the first one that is still ahead.

Realignment and change of reference
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``realign_i`` ramps the reference down over 24 frames and then puts it back into aligning, where the rules above apply to the queue heads that follow. A resynchronization of the reference by the ingress does the same without the ramp, since the ring no longer holds the old audio.

A new ``ref_select`` takes effect at the next group boundary of the two streams concerned. ``ref_change_o`` pulses once for each change, at the first group boundary of the new reference after the commit, whatever its playout state. A stream with no group in progress, such as a disabled or waiting one or one whose port's bit-clock side is in reset, is at a boundary. The servo therefore drops its lock before the new reference has ramped down and aligned, and the stream does not pulse again when it switches to bypass. The old reference becomes a resampled stream. If at least 32 samples plus ``PACKET_FRAMES`` lie between its read index and its commit index, it goes on in place at ``x = i`` with a zero fraction and no break. Otherwise it ramps down over 24 frames, restarts at ``x = whole_index - fill_target`` and ramps up. The new reference ramps down over 24 frames if it was playing, switches to bypass and aligns.

Measurement records
~~~~~~~~~~~~~~~~~~~

While the reference plays, a produced frame whose read index equals the queue head's index records the due time and the frame's position f in its group, and pops the head. Heads that the read index has passed are popped unused. When the port reports the start of that group, ``ref_meas_o`` carries the departure ``E + f * P / F`` and the due time, with ``overshoot`` zero. A group that was missed gives no record.

For a resampled stream, the frame in which floor(x) first reaches or passes the head's index records the due time, f and the overshoot, and pops the head. The overshoot is x minus the index, unsigned with 2 integer and 32 fraction bits. A head seen in the frame that passes it has an overshoot below the ratio, and no record has one of two samples or more. Its report gives ``rate_meas_o`` in the same way.

A stream holds one record per group, and the rate estimator takes one measurement per word-clock period. While the stream's timestamps lie more than one group apart, floor(x) passes at most one head per group, so every timestamp that reaches the head of the queue while the stream plays gives exactly one measurement. These heads are popped unused:

* a head passed in a group that already has its record, which happens when the timestamps lie one group apart or closer and the ratio is above one,
* heads whose index lies below floor(x) at the start of the stream (``whole_index - fill_target``, or i when the old reference goes on in place), since the read position passed them before the stream played,
* a head that floor(x) has passed by two samples or more, which follows skipped frames or a queue that fell behind,
* heads passed while the stream ramps down for a change of reference.

The queue is popped at most once per frame, so timestamps one frame apart or closer are not all seen.

A record keeps the role that its stream had when the record was made. When its measurement is finished, it goes to ``ref_meas_o`` only if it was made by the reference and its stream is still ``global_ctl_i.ref_select``, and to ``rate_meas_o`` only if it was made by a resampled stream that is still not selected. A record made before a change of ``ref_select`` and finished after it is therefore dropped, and no event or counter records the drop. Both streams concerned pop their heads unused until they take their new roles, so after a change each stream's measurements resume with its first record in the new role.

A report gives a measurement, and an aligning frame a verdict, only if a word-clock edge was timestamped fewer than 256 core cycles before the report and ``period_i`` lies within 1/256 of the nominal 20,833.33 ns (1,365,333,333 in units of 2^-16 ns). A report that follows its edge by more, such as a start at the wrap of the bit count, or a period ended by a moved edge, drops the record, so a single odd period leaves the loops alone and a lasting shift reaches them from the next period on. The measurement carries in ``period`` the word-clock period that ended at its report's edge, which its departure uses.

Fill
~~~~

The fill of a stream is ``whole_index * 2^16 - floor(n * 2^16)`` for the read position n (i of the reference, x of a resampled stream), in samples with 16 fraction bits, saturated to the signed 32-bit range. It is sampled in the first frame that is prepared after the stream's whole index has moved, from the whole index as the frame is prepared and the read position of that frame before its advance, and the sample is held until the next one. Because the read position moves only between frames, the sample is the fill just after the latest whole packet was committed, resolved to the fraction of x, and a change of theta moves it continuously. It does not depend on the frame in which a measurement falls.

Each stream has a flag that is set whenever its whole index moves and while it is not playing. The scheduler sees the move from the commit index and the writing flag: a commit step seen while ``pub_i[s].writing`` is low, or a step seen while it was high followed by its fall. A frame prepared with the flag set clears it at the grant of its preparation, which reads the whole index in the next cycle, and takes the sample. A move up to the grant is in the sample, and a later one sets the flag again. The commit index moves over a packet one frame at a time, so a preparation can fall inside a packet's writes, and it then reads the whole index of the packet before. A sample is taken within one group after a packet's writes end, given the stream is prepared every group. If the writes of the next packet begin before that preparation, as with a source that paces its beats over nearly the whole packet interval, the sample is still the one of the latest whole packet, taken later by the time until the preparation, so it can lie up to one advance of the read position below the fill just after the commit. A packet whose beats are paced is whole only after its last beat, so its sample is taken that much later than for the same packet sent at full speed, and lies lower by the advance of the read position over that time.

The first frame of a group is prepared once the group's report has come, and each later frame once the frame before has been issued and all its entries have reached the port FIFO. The port FIFO paces them, because an entry is issued only when the FIFO has room for it. In steady play the FIFO of 16 entries still holds the C x F entries of the starting group at the report, so frame f of the new group is issued in full only after the port has sent C x (F + f + 1) - 16 of them. At the largest channel count (16 x 48 kHz / R) the frames of a group are therefore prepared about one frame period apart. The sample then resolves the arrival of a packet to a frame, and moves by one advance of the read position (one sample within 1,000 ppm) as the arrival crosses a preparation. With fewer channels, each frame that fits in the free entries is followed at once by the preparation of the next, within the time that its entries take to reach the FIFO, so the sample moves by one sample at each of these preparations within that short span. At 96 kHz it moves by two samples with up to five channels, and at 192 kHz by four samples with up to two channels and by two samples with three.

A measurement record takes the held sample as its frame records, after the frame's own sample if it takes one. A record made at an alignment comes before its frame is prepared, and takes the sample of that frame. The record carries the sample to ``ref_meas_o.fill`` or ``rate_meas_o.fill``, and the rate estimator's fill loop uses ``rate_meas_o.fill``. A record made in a frame whose preparation fell inside a packet's writes carries the sample held from before that packet.

``status_o[s].fill`` is the held sample of stream s. It is zero while the stream is not playing and until its first sample, which the first frame that the stream prepares as playing takes, because the flag is still set. ``status_o[s].ratio`` is ``ratio_i[s]``.

Resampler
---------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``job_valid_i``, ``job_i``, ``job_ready_o``
     - in, in, out
     - ``bmcr_job_t``
     - jobs
   * - ``result_valid_o``, ``result_o``
     - out
     - ``bmcr_job_result_t``
     - one result per job, in job order
   * - ``tap_rd_valid_o``, ``tap_rd_addr_o``, ``tap_rd_ready_i``
     - out, out, in
     - 14-bit address
     - tap reads
   * - ``jb_rdata_i``
     - in
     - 24 bits
     - tap data, one cycle after the grant
   * - ``prod_valid_i``, ``prod_i``, ``prod_ready_o``
     - in, in, out
     - ``bmcr_prod_req_t``
     - product jobs
   * - ``prod_rsp_valid_o``, ``prod_rsp_o``
     - out
     - 47 bits signed
     - ``a * b``
   * - ``coef_req_valid_i``, ``coef_req_i``, ``coef_req_ready_o``
     - in, in, out
     - ``bmcr_coef_req_t``
     - coefficient table access from the registers
   * - ``coef_rsp_valid_o``, ``coef_rsp_rdata_o``
     - out
     - 40 bits
     - read data of a coefficient read

Arithmetic
~~~~~~~~~~

The table word at address a holds ``coef[a]`` as a 22-bit signed value in bits 39:18 and ``delta[a]`` as an 18-bit signed value in bits 17:0, both with an LSB of 2^-21. For a consistent table ``delta[a] = coef[a + 1] - coef[a]`` with ``coef[4096]`` the peak, and the prototype h is symmetric, ``h[j] = h[8192 - j]``.

A job with fraction ``frac`` computes, for taps k from 0 to 63:

#. the sample ``s_k``, read from ``ring_base + ((start_slot + k) mod depth)`` if ``first_tap <= k < end_tap`` and zero otherwise,
#. the phase ``P = frac[31:25]`` and interpolation fraction ``phi = frac[24:9]``,
#. the point ``j0 = 128 * (63 - k) + P``,
#. if ``j0 < 4096``, the address ``a = j0`` and weight ``w = phi``, otherwise ``a = 8191 - j0`` and ``w = 65536 - phi``, a 17-bit value,
#. the interpolated coefficient ``c_k = ((coef[a] << 16) + delta[a] * w) >>> 15``, kept to 23 bits,
#. the product ``s_k * c_k``, 47 bits.

The 64 products are summed into a 48-bit accumulator, wrapping. The output is ``(acc + 2^21) >>> 22`` saturated to the 24-bit range, where the rounding sum is formed in 49 bits and does not wrap. The interpolated coefficient keeps the low 23 bits of the shifted sum, which wraps only for an inconsistent table. At a zero fraction tap 31 reads floor(x) at the peak of the prototype. Multiplier one forms ``delta[a] * w`` and multiplier two forms ``s_k * c_k``, each as one ``*`` in its own pipeline stage with registered operands and product.

Coefficient table
~~~~~~~~~~~~~~~~~

The prototype is a least-squares lowpass of 8,193 points at 128 times the stream rate, with its passband to 20 kHz and its stopband from 24 kHz weighted 1,000 to 1, made exactly symmetric and scaled for unity DC gain. Its passband ripple is 0.011 dB peak to peak and its stopband attenuation 91.8 dB from 24 kHz, with the linear interpolation between table points included. The table is generated by ``dv/tests/cases/gen_coef_table.py`` into ``dv/tests/cases/coef_table.hex``.

The split of 22 coefficient bits and 18 delta bits with an LSB of 2^-21 holds: the coefficients span -408,397 to 1,898,544 and the deltas -6,982 to 18,396, and the fixed-point arithmetic adds noise about 125 dB below a full-scale tone, against a -100 dB THD+N target. The precision is set by the prototype and the interpolation between phases, not by the word widths.

Issue
~~~~~

The datapath issues one tap a cycle and starts the next job in the cycle after the last tap of the current one. A tap whose RAM read is not granted is issued again in the next cycle, and a bubble goes down the pipeline in its place. Taps outside ``[first_tap, end_tap)`` are not read. A product job takes multiplier two in a cycle in which no tap product enters it and returns its result a fixed number of cycles later. A coefficient access from the registers waits until the current job, and a job already handed over, have issued their last taps, and no new job is accepted while one waits. A job takes 64 issue cycles plus one for each tap read that loses the RAM port, so at most 128 at full ingress load. The next job may be accepted during the last tap of the current one.

Media clock servo
-----------------

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``global_ctl_i``, ``stream_ctl_i``, ``loop_ctl_i``
     - in
     - control structs
     - enable, reference rate, codec latency, gains, thresholds, limits
   * - ``tick_i``, ``step_i``, ``period_i``
     - in
     - from the time base
     - 125 us tick, time step, measured word-clock period (unused)
   * - ``ref_meas_valid_i``, ``ref_meas_i``
     - in
     - ``bmcr_meas_t``
     - reference measurements from the scheduler
   * - ``ref_change_i``
     - in
     - pulse
     - the scheduler has selected a new reference
   * - ``freq_o``, ``freq_valid_o``
     - out
     - 32 bits signed, pulse
     - frequency word to the top-level ports
   * - ``realign_o``
     - out
     - pulse
     - the reference must be aligned again
   * - ``locked_o``, ``holdover_o``, ``lock_change_o``, ``phase_error_o``
     - out
     - levels, pulse, 32 bits signed
     - status

All values are two's complement. The servo keeps the integrator I and the output Y, both in units of 2^-32 and bounded by L = ``FREQ_LIMIT``, the saturation flags of the last update, a fresh measurement with its error E, the length in ticks of the good or bad run, the count of ticks without a measurement and the lock and holdover states.

A measurement gives ``E = sat32(departure - due - (CODEC_LATENCY << 16))``, where the difference is taken modulo 2^64 and read as signed before it is saturated to 32 bits. E is in units of 2^-16 ns, so it saturates at about +/-32.8 us. A positive E means the sample left late. A newer measurement replaces one that no tick has used. While the servo is unlocked, a measurement whose magnitude exceeds half a frame period is discarded, ends both lock runs and pulses ``realign_o``. The half frame is the measurement's own ``period`` shifted right by one plus log2 of the reference's frames per group, with the rate of ``stream_ctl_i[ref_select]`` taken in the cycle in which the measurement arrives, so the bound is that of the edge its report belongs to. ``period_i`` is not used by the servo.

At each tick, in this order:

#. A step since the previous tick discards the fresh measurement, clears the lock and ends both runs, and the tick goes on as one without a fresh measurement (item 3).
#. A fresh measurement updates the loop with the gains in force (acquisition while unlocked, tracking while locked), scaled to the measurement interval. N is one more than the count of ticks without a measurement, which is the number of ticks since the previous update, and n is log2 of N rounded at 1.5 times each power of two: 0 for N = 1, 1 for N = 2, 2 for N = 3 to 5, 3 for N = 6 to 11, 4 for N = 12 to 23 and 5 for N of 24 or more. The shifts used are ``kp = max(KP_SHIFT, n + 1)`` and ``ki = max(KI_SHIFT - n, n + 2)``, so with one measurement per tick they are the registers' own. ``P = E >>> kp``, ``D = E >>> ki``. D is set to zero when it would push further in the direction in which the last output saturated, and also when it would push further in the direction in which ``I + P`` lies beyond the limit, with I before this update (``I + P > L`` and D positive, or ``I + P < -L`` and D negative). ``I = clamp(I + D, -L, L)``, and ``Y = clamp(I + P, -L, L)``, with the saturation flags set when the clamp acts. The magnitude of E then counts as good when it is at most ``LOCK_THRESHOLD`` and as bad when it exceeds ``UNLOCK_THRESHOLD``. A good error starts a good run of one tick, or extends the good run in progress by one, and clears the bad run. A bad error does the same for the bad run, and an error between the two ends both runs. When the good run has reached ``LOCK_COUNT`` ticks at a good error, the servo locks, and when the bad run has reached ``LOCK_COUNT`` ticks at a bad error, it unlocks. At a change of lock the integrator is handed over to the new gains. With P_old and P_new the terms E shifted by the kp of the old and the new gains with the same n, and ``T = I + P_old - P_new`` with I as this update left it, a lock sets ``I = clamp(T, -L, L)``. An unlock sets ``I = T`` when the clamp of Y did not act in this update and T lies within [-L, L], and keeps I otherwise. While the acquisition kp is not above the tracking kp, the next output at the same E therefore equals Y whenever an integrator within the limits can give it. An unlock from a large error, whose Y saturated, leaves I alone, because the stronger acquisition term saturates the output in the same direction, and the hand-over never clamps I at the limit opposite to the error. The tick count without a measurement and holdover are cleared.
#. A tick without a fresh measurement extends the run in progress, good or bad, by one tick, and counts as a tick without a measurement. Its own n, formed from its N as for an update, is compared with the n of the last update, which is zero before the first update. When it is larger, the measurement is overdue by about half an interval or more, and the tick sets ``Y = clamp(I, -L, L)``, so the word holds the frequency estimate without the last proportional term. When the count reaches ``HOLDOVER_TICKS`` the servo enters holdover, drops the lock, ends both runs and sets ``Y = clamp(I, -L, L)``.
#. ``freq_o`` takes Y and ``freq_valid_o`` pulses.

Lock is thus qualified over elapsed time. A run of ``LOCK_COUNT`` ticks spans ``LOCK_COUNT`` x 125 us whatever the packet interval, and it contains at least one measurement because it starts with one. With one measurement per tick (125 us packets) it is ``LOCK_COUNT`` good errors in a row. With 1 ms packets and the default ``LOCK_COUNT`` of 16 the servo locks at the third good error in a row.

While the global enable is low the servo holds I, Y and the counts at zero, stays unlocked and issues no words. ``ref_change_i`` drops the lock, ends both runs, discards the fresh measurement and any measurement that has arrived but is not yet committed, and keeps I. A lock after a step, holdover, a realignment or a change of reference therefore needs a full good run on the new timing. ``lock_change_o`` pulses on every change of ``locked_o``, and ``phase_error_o`` is the last E.

Rate estimator
--------------

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``global_ctl_i``, ``stream_ctl_i``, ``loop_ctl_i``
     - in
     - control structs
     - codec latency, fill targets, gains, thresholds and limits
   * - ``step_i``
     - in
     - from the time base
     - time step
   * - ``rate_meas_valid_i``, ``rate_meas_i``
     - in
     - ``bmcr_meas_t``
     - measurements of resampled streams from the scheduler
   * - ``status_i``
     - in
     - ``bmcr_stream_status_t [4]``
     - state of each stream
   * - ``prod_valid_o``, ``prod_o``, ``prod_ready_i``, ``prod_rsp_valid_i``, ``prod_rsp_i``
     - out, out, in, in, in
     - ``bmcr_prod_req_t``
     - product jobs on the resampler's second multiplier
   * - ``ratio_o``
     - out
     - ``logic [33:0] [4]``
     - resampling ratio, exactly one while a stream is not resampled
   * - ``locked_o``, ``lock_change_o``, ``phase_error_o``
     - out
     - per stream
     - status

One datapath serves the four streams in turn. Each stream has a ratio integrator R, an offset O of 48 bits, the trim theta and its fill integrator T (both signed 32 bits in units of 2^-8 ns), counters of good and bad errors, a lock state and a flag that marks its next measurement as the first. A stream that is not playing as a resampled stream, including the reference, holds ``ratio_o`` at one, R, O, theta and T at zero, the counts and ``phase_error_o`` at zero, ``locked_o`` low and the first flag set. A step sets the first flag of every stream.

A measurement of stream s is handled as follows:

#. The overshoot is turned into time with both of its integer bits, so any overshoot below four samples is converted, although the scheduler sends none of two samples or more. It takes one product job and, for two samples or more, one addition: ``a = overshoot[33:10]`` and ``b = frame_period >> 9``, where the frame period is the measurement's ``period`` shifted right by log2 of the stream's frames per group, and ``ov = (A * b) >> 13`` in 2^-16 ns, with A the 24 bits of a read as unsigned. The multiplier reads a as signed, so when ``overshoot[33]`` is set the estimator adds ``b << 11`` to ``(a * b) >>> 13``, which gives the same ov. The period comes with the measurement and the stream's rate is taken in the cycle in which the measurement arrives, and both are kept with it, so the product uses the period of the edge that the report belongs to, even when another edge is timestamped between the report and the start of the measurement. For a frame period below 2^31 (a word clock above 30.5 kHz) ov lies below the exact product of overshoot and frame period by less than 1,537 units (24 ps) for overshoots below two samples and by less than 2,561 units (40 ps) below four.
#. ``U = departure - ov - due - (CODEC_LATENCY << 16)`` modulo 2^48, read as signed. Due times are extended against local time within 2^31 ns, late packets are dropped and a ring holds far less than a second of audio, so U keeps its true value for any codec latency below one second.
#. If the first flag is set, ``O = U``, theta and T are zero, R stays zero and the flag is cleared. The stream starts at equilibrium and its ratio stays one. O holds the difference between the natural fill and the fill target, which can be far larger than the trim range.
#. Otherwise ``E = sat32(U - O - (theta << 8))``, the difference taken modulo 2^48 and read as signed. ``P = E >>> RATE_KP_SHIFT`` and ``D = E >>> RATE_KI_SHIFT``, with the shifts of the register whatever the packet interval. D is set to zero when it would push further in the direction in which the stream's last ratio offset saturated. ``R = clamp(R + D, -L, L)`` and the ratio offset is ``clamp(R + P, -L, L)``, with the fixed limit L of 4,294,967 (1,000 ppm) and the saturation flags set when the clamp acts, and ``ratio = 2^32 + offset``. The servo's scaling of its shifts to the measurement interval and its hold of D while ``I + P`` lies beyond the limit do not apply here. The fill error is ``F = fill - (FILL_TARGET << 16)`` in samples with 16 fraction bits, where fill is exactly the measurement's own ``fill`` field, never ``status_i``. With ``sh(v, k)`` an arithmetic right shift by k for k of zero or more, and a left shift by -k saturated to 32 bits otherwise, ``W = sh(F, FILL_KI_SHIFT + 8)``, ``T = clamp(T + W, -M, M)`` and ``theta = clamp(-(T + sh(F, FILL_KP_SHIFT + 8)), -M, M)`` with M = ``FILL_LIMIT``. W is taken as zero when it is positive and the stream's saturation flag of the upper ratio limit is set, or negative and the flag of the lower limit is set, with the flags as the stream's previous update left them (the flags of the anti-windup of R). Lock follows the servo with the same thresholds and ``LOCK_COUNT``, but the runs are counted in measurements of the stream, since the estimator has no tick. Its timestamp loop settles over tens of milliseconds at any packet interval, so a count of measurements never sets its lock time.

So a sample that leaves late raises the ratio and the stream reads faster, and a ring that holds more than its target lowers theta, which does the same.

The fill loop holds the ring at its target by giving up the presentation-time alignment of the stream. Its trim moves the time at which each index leaves by up to ``FILL_LIMIT``, at most 8.39 ms and 2.56 ms at reset (123 samples at 48 kHz). A change of the network delay within that range is taken out of the fill, and the stream's samples then leave early or late against their presentation times by the change. Beyond it, theta stays at the limit and the fill keeps the rest. The trim acts through the timestamp loop, so the ratio clamp bounds the speed of the correction. A fill error of N samples needs at least ``N / (1,000 ppm - d)`` frames, where d is the talker's offset against the word clock in the direction of the correction. Ten samples at 48 kHz with a talker 40 ppm fast take at least 217 ms, whatever the fill gains. W is held while the ratio is clamped in its direction, because T would otherwise wind up over the slew and overshoot the target by as much again.

The fill loop therefore sees one definition of fill, the one of section Scheduler, Fill: the whole index minus the read position in samples with 16 fraction bits, signed 32 bits, sampled in the first frame prepared after the whole index moved, and held, so it is the fill just after the latest whole packet was committed. The record takes the held sample and carries it as ``bmcr_meas_t.fill``. The stream's ``FILL`` register shows the held sample, which can be newer than the one of the last measurement. Over a packet interval the fill falls by ``PACKET_FRAMES`` from that value, so a ring held at ``FILL_TARGET`` holds ``FILL_TARGET - PACKET_FRAMES`` samples just before a packet lands.

The loop state of each stream is written through clock gates (``bmcr_clock_gate``, section Wrappers) instead of a hold multiplexer per bit, one gate for each group that is written in the same cycle: the low and the high part of O, T, theta, R, and the commit group (ratio offset, saturation flags, counts, lock and ``phase_error_o``). The gates of R and of the commit group are also open while the stream is not resampled, which clears them. The enables are formed from flops and settle within half a cycle. The first flag, the deferred step and ``lock_change_o`` keep their multiplexers.

The estimator holds three measurements, one per resampled stream, and finishes each within 300 cycles, waits for the product job and the other streams included. It therefore takes every measurement as long as no stream sends its next one within 300 cycles of the last. The scheduler holds one record per stream and group and sends it on the group's report, so a stream sends at most one measurement per word-clock period (8,000 cycles). With 1-frame packets at 192 kHz a stream has four timestamps per word-clock period, and the scheduler records them one per group, so the rate loop sees at most one measurement per stream and word-clock period (48 kHz) whatever the packet size, and none is dropped as long as the timestamps do not come faster than that on average. The servo takes a measurement within 8 cycles, and ticks are at least 16 cycles apart.

Codec port and framer
---------------------

``bmcr_tdm_framer`` captures ``wclk_i`` on the rising edge of ``bclk_i``, detects its rising edge and keeps the 9-bit bit count of the period, which restarts at every edge and wraps after 512. It decodes the count once for the four ports: the bit within the slot, the first bit of every slot after slot 0, and for each rate the slot index, the first bit of a frame and whether the frame is the last of the period. With L the count of the period in play plus one, which equals P of the interface, it pulses ``period_start_o`` at bit 0 after a wrap and after an edge with L of 256 or more, and ``period_cut_o`` at bit 0 after an edge with L from 24 to 255. In a period that a wrap started, the bounds are 257 and 24 to 256. An edge with L below 24 gives neither pulse and restarts the count, except a late edge. A late edge comes with L of 1 or 2 in a period that a wrap started. It leaves the count running and is stored as L, and at the next count of 511 the count is held for L more bit clocks before it wraps or the next edge restarts it. The held bits are the zero padding of the last slot, so no frame sync and no sample bit moves. Each ``bmcr_codec_port`` picks the decode of its own rate and launches ``tdm_fsync_o`` and ``tdm_sdata_o`` from flops on the falling edge of ``bclk_i``.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - domain
     - meaning
   * - ``push_i``, ``entry_i``, ``space_o``
     - in, in, out
     - core
     - FIFO writes and free entries, counted from the synchronized read pointer
   * - ``live_o``
     - out
     - core
     - both sides of the port are out of reset
   * - ``report_valid_o``, ``report_o``
     - out
     - core
     - one report per period start while enabled and live, ``report_o`` read only with the valid
   * - ``ctl_i``
     - in
     - core
     - port configuration, quasi-static
   * - ``frame_first_i``, ``frame_last_i``, ``slot_i``, ``slot_bit_i``, ``slot_first_i``
     - in
     - bit clock
     - decode of the bit count, from the framer
   * - ``period_start_i``, ``period_cut_i``
     - in
     - bit clock
     - period boundaries, from the framer
   * - ``fsync_o``, ``sdata_o``
     - out
     - bit clock, falling edge
     - TDM outputs

The FIFO holds 16 entries of ``bmcr_fifo_entry_t`` with Gray-coded pointers through ``bmcr_sync``. A slot's sample is sent straight from the head of the FIFO, which is popped after the sample's last bit. The port keeps an expected tag, zero after reset. At a period start:

* if the head entry has ``group_start`` set and the expected tag, the group starts: the entry plays in slot 0 of frame 0, the report carries the tag, and the expected tag moves on,
* otherwise the period plays zero, the report carries the expected tag with ``missed`` set, and the expected tag moves on.

At each later used slot of a started group the head must be a non-start entry, which is played and popped. Otherwise the slot and the rest of the group play zero. A period cut plays the rest of a started group as zero, and gives no report and leaves the expected tag. While a group plays zero, whether missed or cut short, and once its last used slot has been sent, the port pops and discards every entry that is not a group start with the expected tag. The report of a period start also carries ``underrun`` if the previous group had a slot that played zero after its start, a cut included. A cut after the last used slot was sent is no underrun. The bit-clock side holds the report stable from one period start to the next and toggles a flag, which the core side synchronizes.

A disabled port empties its FIFO through the read flush, so no group left from before the disable plays when it is enabled again. It sends no report and drives frame syncs for its rate with zero data. Only the enable of ``ctl_i`` crosses through a synchronizer, reset with the bit-clock side of the port. At each period start the bit-clock side takes the synchronized enable, and at the period start that enables the port it also takes rate and channel count as they stand. Rate and channel count change only while the port is disabled and at least two word-clock periods before it is enabled again, so they are stable when they are taken. A reset of the core domain alone clears the synchronized enable within three bit clocks, and the port keeps its rate. A core reset that falls within a bit clock of the period start that enables a port can change rate and channel count while they are taken, and the port then keeps what it took until it is enabled again.

Each side of a port has its own reset and learns of the other domain's reset only through a ``bmcr_sync``, so it enters reset on an edge of its own clock. The core side is reset by the core reset, and by the bit-clock side's reset two to three core cycles after that side enters it. The bit-clock side is reset by the bit-clock reset, and by a core reset two to three bit clocks after it starts. A core reset holds the core side in reset until the core has seen the bit-clock side in reset, so a core reset of any length restarts both sides. Each side leaves reset two edges of its own clock after it has seen both resets end, the core side after the bit-clock side. ``live_o``, ``space_o`` and ``report_valid_o`` fall on the core clock edge that takes the synchronized bit-clock reset and rise only after the core side has left reset, so a bit-clock reset changes them only on rising edges of ``clk_i``. The FIFO pointers with their synchronizers, both ends of the report toggle and the held report are cleared only while both sides are in reset, because their values cross to the other side. A side that is in reset while the other is not only stops.

Registers
---------

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``apb_req_i``, ``apb_rsp_o``, ``irq_o``
     - in, out, out
     - type parameters
     - APB4 and interrupt
   * - ``global_ctl_o``, ``stream_ctl_o``, ``loop_ctl_o``
     - out
     - control structs
     - active configuration
   * - ``restart_o``
     - out
     - 4 pulses
     - a stream's active configuration changed
   * - ``coef_req_valid_o``, ``coef_req_o``, ``coef_req_ready_i``, ``coef_rsp_valid_i``, ``coef_rsp_rdata_i``
     - as the resampler
     -
     - coefficient table access
   * - ``ingress_evt_i``, ``sched_evt_i``, ``status_i``, ``step_i``
     - in
     - from the units
     - events and status

The register file keeps one shadow and one active copy of each stream configuration. An access is decoded in its setup phase, which also decides ``pslverr``, and the addressed word is selected from the captured address in the access phase, so every register access completes in its first access cycle.

Register bits hold their value through clock gates instead of a load multiplexer per bit. They use the clock-gate wrapper ``bmcr_clock_gate`` (section Wrappers), which passes the clock only while the enable sampled on the falling edge is high, so the gated clock cannot glitch and the bits take their data on the next rising edge. Each byte lane of a register word (``bmcr_regs_word``), each counter, each active copy and the work copy has its own gate. The enables come from rising-edge flops and settle within half a cycle. A register write is therefore taken from the transfer captured in the setup phase, which relies on the APB master keeping ``psel`` and ``penable`` high in the access phase, as the protocol requires and an assertion checks. A transfer is captured in any cycle in which ``psel`` is high and no transfer is held. Normally that is the setup phase. An access phase whose setup phase was cleared by a core reset is captured in its first cycle with ``pready`` low, and completes in the next cycle.

The partition check runs in a sequencer with one work copy of a stream configuration, one accumulator and one pair of comparators. A turn takes 12 cycles: the work copy is loaded from the shadow, base + C x D is formed in six cycles by doubling and adding over the five bits of C, the partition is compared with each other stream's active partition in four cycles, and the last cycle writes the active copy from the work copy or clears the active enable. The end of every accepted partition is kept next to its active configuration for the overlap tests. A stream that the enable commit has not checked yet takes no part in them. A refusal keeps the other active fields, records the reason for ``STATE.REFUSAL`` and pulses ``restart_o`` as an accepted commit does, so the ingress and the scheduler take the disabled configuration at their next boundary. An assertion at the end of ``bmcr_regs_commit`` checks that no two enabled active partitions share a word, leaving out streams that still wait for their turn in the enable commit.

``FREQ_LIMIT`` is saturated at its largest value (Beatrice-MCR interface, section Registers) on its way to the servo and to the read data, while the register itself keeps what was written. At that value a word clock from a synthesizer up to 100 ppm off its nominal frequency still gives periods within the scheduler's 1/256 check (section Measurement records), the timestamps' error of up to one core cycle included, so the servo cannot drive the word clock to where no measurement returns. The longer periods of a slow word clock set the bound, which lies near 3,667 ppm.

The read of a stream's ``STATE`` shows ``LOCK`` only while the stream is playing, because the rate estimator clears a stream's lock one cycle after the stream stops being resampled and the state and the lock share the word. A change of ``REF_SELECT`` needs no such mask, because it takes effect at the end of the commit write and the lock has cleared before the next access phase.

The twelve late, missing and discontinuity counters sit in one array with one saturating incrementer, and each counter has a pending flag for an event not yet added. In each cycle the incrementer serves one counter: a pending counter that has a new event first, then the lowest pending counter, then a new event. A counter read takes the incrementer's operand select in its access phase and serves its own counter if that one waits. A clear takes the counter's write in its access phase, sets the counter to the event of its own cycle and drops the pending flag, and no increment is served in that cycle. No event is lost while counted events come at most one in two cycles, which the ingress keeps because it decides a packet in five cycles at the fastest. An assertion checks that no counter gets an event while an earlier one still waits.

Wrappers
--------

``bmcr_sync`` is a two-flop synchronizer of one bit with a reset value. ``bmcr_reset_sync`` asserts its output asynchronously and releases it after two clock edges. ``bmcr_sp_ram`` has parameters ``Words`` and ``Width``, one port with ``req_i``, ``we_i``, ``addr_i``, ``wdata_i`` and ``rdata_o`` one cycle later, and no reset of its contents. Arrays over 4,096 bits map to ASAP7 macros when ``BMCR_ASAP7`` is defined: the jitter buffer to six ``fakeram7_2048x39``, the coefficient table to two by two ``fakeram7_2048x39`` and the timestamp store to one ``fakeram7_128x64``. In simulation the model starts with random contents unless ``BMCR_RAM_ZERO`` is defined, and its read data is unknown except in the cycle after a read. ``bmcr_async_fifo`` has Gray pointers, a free-entry count on the write side and synchronous flush inputs on both sides. Its pointers and their synchronizers are cleared only while ``wrst_ni`` and ``rrst_ni`` are both low. A side whose reset is low alone shows no free entry or no valid head, and its pointer holds. Each side registers only its Gray pointer and decodes the binary pointer from it for the address and the count. Each entry is clocked through its own ``bmcr_clock_gate``, enabled in the push cycle, so the entry takes the data of the push cycle on the rising edge that ends it and needs no hold multiplexer. ``push_i`` must come from flops on the rising edge of the write clock and settle within half a cycle.

``bmcr_clock_gate`` passes a rising edge of ``clk_i`` to ``clk_o`` when ``enable_i`` was high in the cycle that the edge ends. Its generic model holds the enable in a flop on the falling edge, which changes only while the clock is low, so the gated clock cannot glitch. The gate is held open while ``rst_ni`` is low, so the flops behind it see clock edges during reset and leave it with their reset values whatever state they started in. With ``BMCR_ASAP7_CLOCK_GATE`` defined it is the library's integrated clock gate ``ICGx1_ASAP7_75t_R`` with its test enable low. ``bmcr_toggle_sync`` carries a pulse to another clock domain as a toggle through ``bmcr_sync``, and its pulses must be far enough apart for each toggle to cross before the next.
