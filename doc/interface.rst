Beatrice-MCR interface
======================

Beatrice-MCR is a listener for up to four synchronous audio streams. It is seen through its ports and its registers. This document specifies both, completely enough to verify the block from it. Internal units and their joins are specified in the Beatrice-MCR unit specification.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - domain
     - clock
     - nominal rate
     - reset
   * - core
     - ``clk_i``
     - 384 MHz (2.604 ns)
     - ``rst_ni``
   * - bit clock
     - ``bclk_i``
     - 24.576 MHz (512 bit clocks per 48 kHz word-clock period)
     - ``bclk_rst_ni``

Both resets are active low. Each is asserted asynchronously and released through a two-flop reset synchronizer in its own domain, so the logic behind it leaves reset on the second rising clock edge after the pin rises.

``wclk_i`` comes from the same oscillator as ``bclk_i``. It must change only on a falling edge of ``bclk_i``, within the minimum and maximum input delays of the constraints, and it is captured once on the rising edge of ``bclk_i`` by one flop shared by all four ports. The core domain samples ``wclk_i`` through its own two-flop synchronizer.

Reset of one domain alone
~~~~~~~~~~~~~~~~~~~~~~~~~

A reset of the core domain alone returns every core unit and register to its default. While it lasts ``axis_rsp_o.tready`` and ``apb_rsp_o.pready`` are low, ``synth_freq_valid_o`` is low and the write side of every port FIFO is empty. The bit-clock side sees a synchronized copy of the core reset, empties the read side of its FIFOs and keeps driving frame syncs with zero data. Once the core leaves reset, the ports are started again at the next word-clock edge.

A reset of the bit-clock domain alone drives ``tdm_fsync_o`` and ``tdm_sdata_o`` low and empties both sides of every port FIFO. The core keeps running, accepts packets and register accesses, and produces nothing for the ports until the bit-clock side has left reset. The first group after that plays at the third word-clock edge after the bit-clock reset ends, at the latest. Every enabled stream returns to waiting, so the reference aligns again and a resampled stream starts again from its fill target, as after a commit.

An APB access or AXI4-Stream beat that is presented in the first cycle after the internal core reset ends is accepted normally.

Top-level ports
---------------

``bmcr_top`` takes the request and response types as type parameters and its sizes from one parameter of type ``bmcr_cfg_t``. The defaults are the types and values of ``bmcr_pkg``.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - domain
     - contents
   * - ``clk_i``, ``rst_ni``
     - in
     - core
     - core clock and reset
   * - ``bclk_i``, ``bclk_rst_ni``
     - in
     - bit clock
     - bit clock and its reset
   * - ``wclk_i``
     - in
     - bit clock
     - word clock, 48 kHz, changes on the falling edge of ``bclk_i``
   * - ``apb_req_i``, ``apb_rsp_o``
     - in, out
     - core
     - APB4: ``paddr`` (12 bits), ``psel``, ``penable``, ``pwrite``, ``pwdata``, ``pstrb``, ``pprot`` and ``prdata``, ``pready``, ``pslverr``
   * - ``irq_o``
     - out
     - core
     - level interrupt, high while any enabled interrupt status bit is set
   * - ``axis_req_i``, ``axis_rsp_o``
     - in, out
     - core
     - AXI4-Stream ingress: ``tvalid``, ``tdata`` (32 bits), ``tlast``, ``tuser`` and ``tready``
   * - ``time_i``
     - in
     - core
     - local time, 64-bit ns in bits 79:16 and 16 fraction bits in bits 15:0
   * - ``synth_freq_o``, ``synth_freq_valid_o``
     - out
     - core
     - frequency word for the synthesizer, signed, in units of 2^-32, valid for one cycle
   * - ``tdm_fsync_o[3:0]``, ``tdm_sdata_o[3:0]``
     - out
     - bit clock
     - frame sync and serial data of the four codec ports, changing on the falling edge of ``bclk_i``

Ingress stream
--------------

A packet is a burst of beats ending with ``tlast``. Each beat carries one 24-bit sample in ``tdata[23:0]``; bits 31:24 are ignored. ``tuser`` is read on the first beat of a packet only and holds:

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``stream``
     - 2
     - stream number
   * - ``first_index``
     - 32
     - sample index of the first frame of the packet
   * - ``pres_time``
     - 32
     - presentation time of that frame, low 32 bits of ns

A packet holds N frames of C interleaved channels, where C is the stream's channel count. Beat b carries channel b mod C of frame b / C, and the frame index of frame k is ``first_index + k``. A packet whose beat count is not a multiple of C is malformed. Its complete frames are kept and the incomplete last frame is discarded.

``tready`` is high whenever the core is out of reset and the ingress holding buffer has room. The ingress never holds ``tready`` low waiting for a decision about a packet. The fate of each packet is decided on its first beat and its remaining beats are always consumed.

Presentation time and due time
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The presentation time is extended to 64 bits as the value congruent to ``pres_time`` modulo 2^32 that lies nearest to the integer part of local time at the first beat, taking the later one at an exact tie. The due time of the first frame is that value plus the stream's ``LATENCY`` register. A sample is played on time when it leaves at its due time plus ``CODEC_LATENCY``.

Packet outcome
~~~~~~~~~~~~~~

Let e be the next expected index of the stream (the commit index), D the stream's ring depth, and d = ``first_index`` - e taken as a signed 32-bit difference. The first beat of a packet is classified by the first rule that matches.

.. list-table::
   :header-rows: 1

   * - rule
     - condition
     - outcome
     - reported
   * - 1
     - global ``ENABLE`` low, or the stream is disabled
     - drop
     - ``MALFORMED`` event
   * - 2
     - due time at or before local time
     - drop
     - ``LATE`` event and late counter
   * - 3
     - the stream has no data yet
     - start: the packet is accepted and its first index becomes the commit index and the first valid index
     - none
   * - 4
     - d < -D, or d >= D
     - resynchronize: the stream is restarted as in rule 3 and its timestamps are discarded
     - ``DISCONT`` event and discontinuity counter
   * - 5
     - -D <= d < 0, the stream plays, and the first index is at or behind the playout horizon
     - drop
     - ``LATE`` event and late counter
   * - 6
     - -D <= d < 0 otherwise
     - drop
     - ``DISCONT`` event and discontinuity counter
   * - 7
     - 0 < d < D
     - gap: indices e to ``first_index`` - 1 of every channel are written as zero, then the packet is accepted
     - ``MISSING`` event and missing counter, once per gap
   * - 8
     - d = 0
     - accept
     - none

An accepted packet is written frame by frame. While the stream plays, a frame whose index would reach the playout tail plus D stops the writes, the rest of the packet is discarded and an ``OVERRUN`` event is reported. The same test is made on the first beat of a packet that rule 7 or 8 would accept. A packet whose first frame fails it is dropped whole, before any gap is filled, and reports ``OVERRUN`` but no ``MISSING``. While the stream waits or aligns, the newest samples overwrite the oldest and no overrun is reported.

Around a gap the stream ramps down to silence over the 24 frames before the gap's first missing index and back up over the 24 frames after its last, one 6 dB step per frame, so every missing sample plays as zero. A second gap that arrives before the playout has passed the end of the first plus 24 frames joins it: the stream stays silent from the first gap to the end of the second, including the samples received between them, and ramps up after the second. The playout's position is the index of the frame it reads (floor(x) for a resampled stream), and a gap that arrives while the stream is not playing always joins a gap still recorded. A start or resynchronization forgets earlier gaps.

The commit index counts complete frames only. A sample becomes visible to the playout once its whole frame is written. The packet's timestamp is stored when ``tlast`` is consumed, and only if the packet's first frame was committed. The timestamp queue of a stream holds 32 entries and a full queue drops the new timestamp, never samples.

Codec ports
-----------

Stream s always plays on port s. A port runs at its stream's rate R of 48, 96 or 192 kHz with 32-bit slots, so a frame is 512, 256 or 128 bit clocks long and carries 16, 8 or 4 slots. Channel c plays in slot c. Slots at or above the channel count, and every slot of a disabled stream, carry zero.

Frame timing
~~~~~~~~~~~~

Let r0 be the first rising edge of ``bclk_i`` at which ``wclk_i`` is captured high after it was captured low. Bit 0 of the word-clock period is launched on the falling edge of ``bclk_i`` that follows rising edge r0 + 1, so the fixed delay from the falling edge at which ``wclk_i`` rises to the launch of bit 0 is exactly two bit clocks. Bit n of the period is launched n bit clocks after bit 0. At rate R the period holds R / 48 kHz frames, and frame f starts at bit f x 512 x 48 kHz / R.

``tdm_fsync_o`` is high for the first bit of every frame and low otherwise. Slot j takes bits 32 j to 32 j + 31 of the frame. Its first 24 bits are the sample, most significant bit first, and its last 8 bits are zero. A codec samples both outputs on the rising edge of ``bclk_i``.

If no ``wclk_i`` edge arrives, the bit count wraps after 512 bit clocks, a period starts at its bit 0 and frames continue on the old alignment. A ``wclk_i`` edge realigns the count, and bit 0 follows it with the fixed delay above. What an edge does is set by P, the time in bit clocks from the previous edge to this one. After a wrap of the count, P is counted from two bit clocks before the bit 0 that the wrap sent, as if an edge had come there. After a bit-clock reset the count starts at bit 0, which the first frame sync marks. No period starts there, and the next edge is judged as if an edge had come two bit clocks before that bit 0. The rule is given in the table of Groups and silence. The periods of a word clock with periods of 512 bit clocks all start at edges.

A sample is said to leave at the start of the frame that carries it. For the servo and rate loops this is the core's timestamp of the word-clock edge plus the frame's position times the frame period, which the core takes as the measured word-clock period divided by the frames of a group. The loops steer every sample to leave at its due time plus ``CODEC_LATENCY``. To make the sound come out of the codec at the due time, software sets ``CODEC_LATENCY`` to minus the sum of the two bit clocks of fixed delay and the codec's own delay.

Groups and silence
~~~~~~~~~~~~~~~~~~

The frames of one word-clock period form a group. A port plays a group only if the whole group's first sample was ready at the start of the period. Otherwise the port plays the whole period as zero and the group is lost. A sample that is not ready at its own slot plays as zero and the rest of that group plays as zero, and so do the samples of a group whose period is cut short before they are sent. All three cases set the stream's ``PORT_UNDERRUN`` event, and a lost group also sets ``GROUP_MISSED``, while the stream plays. A cut that leaves none of the group's samples unsent sets no event. A lost group is skipped by the playout, so the samples that follow it still leave on their own schedule.

A port reports every period start, and no other edge, to the core. A port is held disabled for at least two word-clock edges, as the core sees them, around a change of its stream's rate or channel count, the first enable after reset included, so with no edge since reset every stream waits. Each group is produced for one period start and plays there or not at all, so a period of the wrong length moves the groups that follow it by no more than half a period, the reference and resampled streams alike:

.. list-table::
   :header-rows: 1

   * - P, in bit clocks
     - at the edge
     - the groups after it
   * - 256 to 512, or 257 to 512 after a wrap
     - a period starts at bit 0. Its group plays if its first sample is ready, otherwise it is lost. A group that still has samples to send is cut short, and the group of the new period is then lost.
     - leave 512 minus P early
   * - 24 to 255, or 24 to 256 after a wrap
     - no period starts. The group in play is cut short and its frames after the edge carry zero until the next period starts.
     - leave P late, one period after the edge
   * - 3 to 23, or 1 and 2 after an edge
     - no period starts. The period in play restarts and is sent again from its first bit on the new alignment.
     - leave P late
   * - 1 and 2 after a wrap
     - no period starts and bit 0 is not sent again. The count runs on, and the last bit of the period in play is held for P more bit clocks, so the next period starts on the new alignment and every frame sync stays one bit long.
     - leave P late

An edge that comes 513 to 1024 bit clocks after the previous one finds that the count has wrapped and started a period, and it acts by the table with P reduced by 512. A late edge of one or two bit clocks therefore leaves the group in play unchanged. An edge exactly half a period after a wrap cuts the period instead of starting one. An edge half a period early followed by a missing edge then gives as many period starts as the old grid, so the groups after it keep their place.

The shift stays until the servo has moved the word clock back, and the loops see it as a phase error.

Synthesizer frequency word
--------------------------

``synth_freq_o`` is the signed frequency offset that the synthesizer applies, in units of 2^-32 of its nominal frequency. ``synth_freq_valid_o`` is high for one core cycle each time a new word is issued. A word is issued at every servo tick, 125 us apart, while ``CTRL.ENABLE`` is high.

Registers
---------

The register file is reached over APB4. Register accesses take no wait states: ``pready`` is high in the access phase. The one exception is a transfer whose setup phase was lost to a core reset (see Requests that meet). Coefficient data accesses wait with ``pready`` low for a free cycle of the coefficient memory. An address whose ``paddr[1:0]`` is not zero holds no register. An access to an address that holds no register, or a write to a read-only register, completes with ``pslverr`` high, returns zero and changes nothing. ``pprot`` is ignored. On a write, byte lanes whose ``pstrb`` bit is low are left unchanged, except that a write to a counter clears the whole counter. Bits that hold no field read zero and ignore writes.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x424D4352
   * - 0x004
     - ``CTRL``
     - RW
     - [0] ``ENABLE``, [5:4] ``REF_SELECT`` (shadow)
   * - 0x008
     - ``COMMIT``
     - WO
     - [3:0] ``STREAM``, commit the shadow of each stream whose bit is one. [4] ``REF``, commit ``REF_SELECT``. Reads zero.
   * - 0x00C
     - ``STATUS``
     - RO
     - [0] ``ENABLED``, [1] ``SERVO_LOCK``, [2] ``HOLDOVER``, [3] ``COMMIT_BUSY``, [5:4] ``REF_ACTIVE``
   * - 0x010
     - ``IRQ_STATUS``
     - W1C, RO
     - [0] ``SERVO_LOCK_CHANGE`` (W1C), [1] ``TIME_STEP`` (W1C), [7:4] ``STREAM`` (RO, stream s has an enabled event)
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - [0] ``SERVO_LOCK_CHANGE``, [1] ``TIME_STEP``
   * - 0x020
     - ``COEF_INDEX``
     - RW
     - [11:0] coefficient table index
   * - 0x024
     - ``COEF_DATA_LO``
     - RW
     - bits 31:0 of a table word
   * - 0x028
     - ``COEF_DATA_HI``
     - RW
     - [7:0] bits 39:32 of a table word
   * - 0x040
     - ``SERVO_ACQ``
     - RW
     - [4:0] ``KP_SHIFT``, [12:8] ``KI_SHIFT``, acquisition gains for one measurement per 125 us tick, which the servo scales to longer packet intervals
   * - 0x044
     - ``SERVO_TRK``
     - RW
     - [4:0] ``KP_SHIFT``, [12:8] ``KI_SHIFT``, tracking gains, scaled in the same way
   * - 0x048
     - ``LOCK_THRESHOLD``
     - RW
     - phase error magnitude for lock, 2^-16 ns
   * - 0x04C
     - ``UNLOCK_THRESHOLD``
     - RW
     - phase error magnitude for unlock, 2^-16 ns
   * - 0x050
     - ``LOCK_COUNT``
     - RW
     - [7:0] run length for lock and unlock: 125 us ticks of the servo, measurements of the rate estimator
   * - 0x054
     - ``HOLDOVER_TICKS``
     - RW
     - [15:0] ticks without measurement before holdover
   * - 0x058
     - ``FREQ_LIMIT``
     - RW
     - frequency word limit, 2^-32. A value above 0x00F0_0000 (15,728,640, about 3,662 ppm) acts and reads as 0x00F0_0000
   * - 0x05C
     - ``CODEC_LATENCY``
     - RW
     - signed ns from a sample's departure to the codec output
   * - 0x060
     - ``RATE_SHIFTS``
     - RW
     - [4:0] ``KP_SHIFT``, [12:8] ``KI_SHIFT`` of the timestamp loop
   * - 0x064
     - ``FILL_SHIFTS``
     - RW
     - [5:0] ``KP_SHIFT``, [13:8] ``KI_SHIFT``, signed, of the fill loop
   * - 0x068
     - ``FILL_LIMIT``
     - RW
     - trim limit, 2^-8 ns
   * - 0x070
     - ``SERVO_FREQ``
     - RO
     - last frequency word
   * - 0x074
     - ``SERVO_PHASE_ERROR``
     - RO
     - last reference phase error, 2^-16 ns

Registers reset to zero except these:

.. list-table::
   :header-rows: 1

   * - register
     - reset value
   * - ``SERVO_ACQ``
     - ``KP_SHIFT`` 2, ``KI_SHIFT`` 5
   * - ``SERVO_TRK``
     - ``KP_SHIFT`` 4, ``KI_SHIFT`` 9
   * - ``LOCK_THRESHOLD``
     - 3,276,800 (50 ns)
   * - ``UNLOCK_THRESHOLD``
     - 32,768,000 (500 ns)
   * - ``LOCK_COUNT``
     - 16
   * - ``HOLDOVER_TICKS``
     - 80 (10 ms)
   * - ``FREQ_LIMIT``
     - 4,294,967 (1,000 ppm)
   * - ``RATE_SHIFTS``
     - ``KP_SHIFT`` 6, ``KI_SHIFT`` 13
   * - ``FILL_SHIFTS``
     - ``KP_SHIFT`` 0, ``KI_SHIFT`` -2 (0x3E, a left shift)
   * - ``FILL_LIMIT``
     - 655,360,000 (2.56 ms)

Stream registers
~~~~~~~~~~~~~~~~

Stream s has its registers at 0x100 + 0x40 s.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x00
     - ``CFG``
     - RW shadow
     - [0] ``ENABLE``, [12:8] ``CHANNELS`` (1 to 16), [17:16] ``RATE`` (0 = 48 kHz, 1 = 96 kHz, 2 = 192 kHz)
   * - 0x04
     - ``BASE``
     - RW shadow
     - [13:0] first buffer word of the stream's partition
   * - 0x08
     - ``DEPTH``
     - RW shadow
     - [13:0] ring depth per channel D, in samples
   * - 0x0C
     - ``FILL_TARGET``
     - RW shadow
     - [13:0] target fill of a resampled stream, in samples
   * - 0x10
     - ``PACKET_FRAMES``
     - RW shadow
     - [7:0] largest packet, in frames
   * - 0x14
     - ``LATENCY``
     - RW shadow
     - presentation latency, ns
   * - 0x18
     - ``EVENT_ENABLE``
     - RW
     - mask of ``EVENTS``, same layout
   * - 0x20
     - ``STATE``
     - RO
     - [2:0] ``STATE`` (0 disabled, 1 waiting, 2 aligning, 3 playing, 4 muted), [4] ``LOCK``, [10:8] ``REFUSAL`` (reason of the latest refused commit, see Commit)
   * - 0x24
     - ``FILL``
     - RO
     - signed fill level, samples with 16 fraction bits
   * - 0x28
     - ``RATIO``
     - RO
     - signed ratio minus one, 2^-32
   * - 0x2C
     - ``PHASE_ERROR``
     - RO
     - rate loop error, 2^-16 ns
   * - 0x30
     - ``LATE_COUNT``
     - RO, clear
     - late packets
   * - 0x34
     - ``MISSING_COUNT``
     - RO, clear
     - gaps
   * - 0x38
     - ``DISCONT_COUNT``
     - RO, clear
     - discontinuities
   * - 0x3C
     - ``EVENTS``
     - W1C
     - [0] ``LATE``, [1] ``MISSING``, [2] ``DISCONT``, [3] ``MALFORMED``, [4] ``OVERRUN``, [5] ``UNDERRUN``, [6] ``PORT_UNDERRUN``, [7] ``GROUP_MISSED``, [8] ``LOCK_CHANGE``, [9] ``COMMIT_ERROR``

Reads of a shadow register return the shadow. The counters are 32 bits, stop at their maximum, and are cleared by a write of any value, whatever its ``pstrb``, which completes without ``pslverr``. A counter shows an event at most 24 cycles after the event. ``FILL`` is the stream's fill, the commit index after its latest whole packet minus the read position (the read index of the reference, the fractional read position of a resampled stream), in samples with 16 fraction bits, saturated to the signed 32-bit range. It is sampled in the first frame that the stream prepares after a packet's writes have moved the commit index, so it shows the fill just after the latest whole packet was committed, whatever the pace of the packet's beats, and it holds that sample until the next one. The rate estimator's fill loop takes the same held sample with each measurement. ``FILL`` reads zero while the stream is not playing and until the stream has taken its first sample, normally in its first prepared frame. ``RATIO``, ``PHASE_ERROR`` and ``LOCK`` read zero while the stream is not resampled.

Commit
~~~~~~

A commit copies a stream's shadow into its active configuration after a partition check. The 0-to-1 write of ``CTRL.ENABLE`` commits all four streams and ``REF_SELECT`` at once, so a driver that loads the coefficients, writes each stream, selects the reference, sets the gains and then enables needs no other write. While ``ENABLE`` is high, ``COMMIT`` commits the streams whose bits are set. A second commit of a stream whose earlier commit still waits replaces the waiting one. ``COMMIT`` while ``ENABLE`` is low does nothing. Writing ``ENABLE`` low stops every stream and keeps the active configurations. ``CTRL.ENABLE`` reads back the written bit. ``STATUS.ENABLED`` follows it once the enable commit has finished, and a stream follows it once that commit has finished and its port's bit-clock side is out of reset. ``REF_SELECT`` takes effect at the write that commits it.

The check passes a disabled stream. It refuses an enabled stream for the first of these reasons that applies, where C is the channel count, D the ring depth and R the rate:

.. list-table::
   :header-rows: 1

   * - ``REFUSAL``
     - reason
   * - 1
     - ``RATE`` is 3
   * - 2
     - C is 0 or above 16 x 48 kHz / R
   * - 3
     - D is less than ``FILL_TARGET`` + 64 + ``PACKET_FRAMES``
   * - 4
     - base + C x D is beyond 12,288 words
   * - 5
     - the partition shares a word with the partition of another enabled stream

An accepted commit copies the shadow and clears ``STATE.REFUSAL``. A refused commit stops the stream: its active enable goes low and its other active fields stay, so it holds no partition, and its ingress and port behave as for a disabled stream. The refusal also sets ``STATE.REFUSAL`` to its reason and sets ``COMMIT_ERROR``.

The enable commit checks streams 0 to 3 in order, each against the streams accepted before it in the same commit. ``COMMIT`` checks the named streams in order 0 to 3, each against the active configuration of every other stream as it stands at its turn, so a stream checked earlier in the same commit counts with its outcome, its new configuration or stopped. After every commit no two enabled streams have partitions that share a word.

Streams are checked one at a time, and each turn takes 12 cycles. A stream's turn takes a copy of its shadow, and both the check and the copy into the active configuration use it. When no check runs, the first turn starts in the cycle after the access phase of the commit write. While streams wait, each turn starts 12 cycles after the one before, and the lowest-numbered waiting stream goes next. A shadow write whose access phase ends before the cycle in which its stream's turn starts is used by that turn, and a later one waits for the next commit. So with the access phase of the commit write in cycle 0 and no earlier check running, the k-th stream checked (k from 0 to 3) uses the shadow writes whose access phase is in cycle 12 k or earlier. ``STATUS.COMMIT_BUSY`` is high from the cycle after the commit write until the last turn has ended and its restart has gone out, at most 80 cycles.

A committed stream restarts. Its ingress state takes the new configuration at the next packet boundary and its playout at its next group boundary. An accepted stream then waits for data, and it starts at the first group boundary after the ingress has written a whole packet of it, whatever the pace of that packet's beats.

Coefficient table
~~~~~~~~~~~~~~~~~

The table holds 4,096 words of 40 bits, each a 22-bit signed coefficient in bits 39:18 and an 18-bit signed delta in bits 17:0. A write of ``COEF_DATA_LO`` stores bits 31:0 in a holding register. A write of ``COEF_DATA_HI`` writes the holding register and bits 7:0 to the word at ``COEF_INDEX`` and then increments ``COEF_INDEX``, wrapping at 4,096. A read of ``COEF_DATA_LO`` reads the word at ``COEF_INDEX``, returns bits 31:0 and keeps bits 39:32. A following read of ``COEF_DATA_HI`` returns those and increments ``COEF_INDEX``. Table accesses wait for the resampler to finish the jobs it has accepted, which takes at most 256 cycles.

Interrupts
~~~~~~~~~~

A stream event sets its bit in the stream's ``EVENTS``. ``IRQ_STATUS.STREAM[s]`` is high while ``EVENTS`` and ``EVENT_ENABLE`` of stream s share a set bit. ``irq_o`` is high while any of those is high or a global status bit is set with its ``IRQ_ENABLE`` bit. All enables reset to zero.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - a core reset falls between the setup and the access phase of an APB transfer
     - the transfer is captured in the first cycle of its access phase after the reset, with ``pready`` low in that cycle. It completes in the next cycle, exactly once, so a write lands and a read returns the register.
   * - hardware sets a W1C bit in the cycle that a write clears it
     - the bit stays set
   * - a counter's event and a write that clears that counter
     - an event in the cycle of the write's access phase is counted after the clear, so the counter reads one. An event in an earlier cycle is cleared with the count, even where the counter has not shown it yet.
   * - events of several counters in one cycle
     - every event is counted once
   * - a shadow register is written while its stream's commit waits or is checked
     - the commit uses the write only if the write's access phase ends before the stream's turn starts (see Commit), otherwise the next commit takes it
   * - ``COMMIT`` names a stream whose check is still running
     - the second commit runs after the first
   * - a coefficient access while the resampler runs a job
     - the access waits for the end of that job
   * - a coefficient write while streams play
     - allowed, and it takes effect from the next job on
   * - a packet of a stream that is being committed
     - the packet in progress finishes under the old configuration
   * - ingress writes, resampler tap reads and reference reads on the jitter buffer
     - reference reads first, then writes and tap reads alternating when both wait, then zero-fill writes
   * - two timestamps in one queue slot
     - impossible: a full queue drops the newer one
