`timescale 1ns / 1ps

package bmcr_model_pkg;

  import bmcr_pkg::*;

  // global register offsets
  localparam logic [ApbAddrW-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrW-1:0] AddrCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrCommit = 12'h008;
  localparam logic [ApbAddrW-1:0] AddrStatus = 12'h00C;
  localparam logic [ApbAddrW-1:0] AddrIrqStatus = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrIrqEnable = 12'h014;
  localparam logic [ApbAddrW-1:0] AddrCoefIndex = 12'h020;
  localparam logic [ApbAddrW-1:0] AddrCoefDataLo = 12'h024;
  localparam logic [ApbAddrW-1:0] AddrCoefDataHi = 12'h028;
  localparam logic [ApbAddrW-1:0] AddrServoAcq = 12'h040;
  localparam logic [ApbAddrW-1:0] AddrServoTrk = 12'h044;
  localparam logic [ApbAddrW-1:0] AddrLockThreshold = 12'h048;
  localparam logic [ApbAddrW-1:0] AddrUnlockThreshold = 12'h04C;
  localparam logic [ApbAddrW-1:0] AddrLockCount = 12'h050;
  localparam logic [ApbAddrW-1:0] AddrHoldoverTicks = 12'h054;
  localparam logic [ApbAddrW-1:0] AddrFreqLimit = 12'h058;
  localparam logic [ApbAddrW-1:0] AddrCodecLatency = 12'h05C;
  localparam logic [ApbAddrW-1:0] AddrRateShifts = 12'h060;
  localparam logic [ApbAddrW-1:0] AddrFillShifts = 12'h064;
  localparam logic [ApbAddrW-1:0] AddrFillLimit = 12'h068;
  localparam logic [ApbAddrW-1:0] AddrServoFreq = 12'h070;
  localparam logic [ApbAddrW-1:0] AddrServoPhaseError = 12'h074;

  // FREQ_LIMIT acts and reads as this value when it is written above it
  localparam bit [31:0] FreqLimitMax = 32'h00F0_0000;

  // stream register offsets
  localparam logic [ApbAddrW-1:0] StreamAddrBase = 12'h100;
  localparam logic [ApbAddrW-1:0] StreamAddrStride = 12'h040;
  localparam logic [ApbAddrW-1:0] OffsetCfg = 12'h00;
  localparam logic [ApbAddrW-1:0] OffsetBase = 12'h04;
  localparam logic [ApbAddrW-1:0] OffsetDepth = 12'h08;
  localparam logic [ApbAddrW-1:0] OffsetFillTarget = 12'h0C;
  localparam logic [ApbAddrW-1:0] OffsetPacketFrames = 12'h10;
  localparam logic [ApbAddrW-1:0] OffsetLatency = 12'h14;
  localparam logic [ApbAddrW-1:0] OffsetEventEnable = 12'h18;
  localparam logic [ApbAddrW-1:0] OffsetState = 12'h20;
  localparam logic [ApbAddrW-1:0] OffsetFill = 12'h24;
  localparam logic [ApbAddrW-1:0] OffsetRatio = 12'h28;
  localparam logic [ApbAddrW-1:0] OffsetPhaseError = 12'h2C;
  localparam logic [ApbAddrW-1:0] OffsetLateCount = 12'h30;
  localparam logic [ApbAddrW-1:0] OffsetMissingCount = 12'h34;
  localparam logic [ApbAddrW-1:0] OffsetDiscontCount = 12'h38;
  localparam logic [ApbAddrW-1:0] OffsetEvents = 12'h3C;

  // servo and loop registers and their reset values
  localparam logic [ApbAddrW-1:0] LoopAddrs[11] = '{
      AddrServoAcq,
      AddrServoTrk,
      AddrLockThreshold,
      AddrUnlockThreshold,
      AddrLockCount,
      AddrHoldoverTicks,
      AddrFreqLimit,
      AddrCodecLatency,
      AddrRateShifts,
      AddrFillShifts,
      AddrFillLimit
  };
  localparam logic [31:0] LoopResets[11] = '{
      32'h0000_0502,
      32'h0000_0904,
      32'd3_276_800,
      32'd32_768_000,
      32'd16,
      32'd80,
      32'd4_294_967,
      32'd0,
      32'h0000_0D06,
      32'h0000_3E00,
      32'd655_360_000
  };

  // fixed values
  localparam logic [31:0] IdReset = 32'h424D_4352;
  localparam int unsigned CommitCheckCycles = 80;
  localparam int unsigned TsQueueDepth = 32;
  localparam int unsigned MarginFrames = 64;
  localparam int unsigned RingWords = 12288;
  localparam int unsigned PortSlots = 16;
  localparam int unsigned CoefTableWords = 4096;

  // EVENTS bits
  localparam int unsigned EventLate = 0;
  localparam int unsigned EventMissing = 1;
  localparam int unsigned EventDiscont = 2;
  localparam int unsigned EventMalformed = 3;
  localparam int unsigned EventOverrun = 4;
  localparam int unsigned EventUnderrun = 5;
  localparam int unsigned EventPortUnderrun = 6;
  localparam int unsigned EventGroupMissed = 7;
  localparam int unsigned EventLockChange = 8;
  localparam int unsigned EventCommitError = 9;
  localparam int unsigned EventW = 10;

  // STATE.REFUSAL codes, in the order the commit check applies them
  localparam int unsigned RefusalNone = 0;
  localparam int unsigned RefusalRate = 1;
  localparam int unsigned RefusalChannels = 2;
  localparam int unsigned RefusalDepth = 3;
  localparam int unsigned RefusalFit = 4;
  localparam int unsigned RefusalOverlap = 5;

  // events that the ingress decides on its own
  localparam logic [EventW-1:0] IngressEventMask = 10'h01F;

  // events of the playout, and the rate loop's lock, left to timing
  localparam logic [EventW-1:0] PlayoutEventMask = 10'h0E0;
  localparam logic [EventW-1:0] LockEventMask = 10'h100;

  typedef enum int {
    RegAbsent,
    RegRw,
    RegRo,
    RegWo,
    RegW1c,
    RegClear
  } reg_access_e;

  typedef enum int {
    PktDrop,
    PktStart,
    PktResync,
    PktGap,
    PktAccept
  } packet_action_e;

  // playout view that the ingress checks against
  typedef struct {
    bit valid;
    bit [IndexW-1:0] tail;
    bit [IndexW-1:0] horizon;
  } play_view_t;

  typedef struct {
    int rule;
    packet_action_e action;
    bit [EventW-1:0] events;
    bit [63:0] extended_ns;
    bit [63:0] due_ns;
    int unsigned frames_written;
    int unsigned gap_frames;
    bit gap_merged;
    bit cut;
    bit timestamp_pushed;
    bit timestamp_dropped;
  } packet_result_t;

  typedef struct {
    bit enable;
    int unsigned channels;
    int unsigned rate;
    int unsigned base;
    int unsigned depth;
    int unsigned fill_target;
    int unsigned packet_frames;
    bit [31:0] latency_ns;
  } stream_config_t;

  // signed difference of two indices
  function automatic int index_diff(bit [IndexW-1:0] a, bit [IndexW-1:0] b);
    return int'(a - b);
  endfunction

  function automatic int unsigned frames_per_rate(int unsigned rate);
    case (rate)
      1: return 2;
      2: return 4;
      default: return 1;
    endcase
  endfunction

  // presentation time extended against local time, later one at a tie
  function automatic bit [63:0] extend_time(bit [31:0] pres_time, bit [63:0] now_ns);
    bit [31:0] diff;
    diff = pres_time - now_ns[31:0];
    if (diff == 32'h8000_0000) return now_ns + 64'h8000_0000;
    return now_ns + {{32{diff[31]}}, diff};
  endfunction

  // arithmetic shift of the mute ramp
  function automatic logic [SampleW-1:0] mute_sample(logic [SampleW-1:0] sample,
                                                     int unsigned shift);
    if (shift >= MuteShift) return '0;
    return SampleW'($signed(sample) >>> shift);
  endfunction

  class bmcr_model_stream;
    int unsigned id;
    bit active;
    bit [IndexW-1:0] commit_index;
    bit [IndexW-1:0] first_valid;
    bit gap_valid;
    bit [IndexW-1:0] gap_start;
    bit [IndexW-1:0] gap_end;
    int unsigned channels;
    int unsigned depth;
    bit [TsIndexW+DueW-1:0] ts_queue[$];
    logic [SampleW-1:0] ring[bit [IndexW-1:0]][];
    logic [SampleW-1:0] history[bit [IndexW-1:0]][];
    bit [63:0] first_due[bit [IndexW-1:0]];

    // gaps since the start, merged ones as one
    bit [IndexW-1:0] gap_history_start[$];
    bit [IndexW-1:0] gap_history_end[$];

    function new(int unsigned id);
      this.id = id;
      restart();
    endfunction

    function void restart();
      active = 0;
      history.delete();
      first_due.delete();
      commit_index = '0;
      first_valid = '0;
      gap_valid = 0;
      gap_start = '0;
      gap_end = '0;
      ts_queue.delete();
      ring.delete();
      gap_history_start.delete();
      gap_history_end.delete();
    endfunction

    function void anchor(bit [IndexW-1:0] index);
      active = 1;
      commit_index = index;
      first_valid = index;
      gap_valid = 0;
      ts_queue.delete();
      ring.delete();
    endfunction

    function void commit_frame(logic [SampleW-1:0] frame[]);
      ring[commit_index] = frame;
      history[commit_index] = frame;
      if (ring.exists(commit_index - 2 * depth)) ring.delete(commit_index - 2 * depth);
      commit_index++;
      if (index_diff(commit_index, first_valid) > int'(depth)) begin
        first_valid = commit_index - depth;
      end
    endfunction

    // sample as the playout must read it
    function logic [SampleW-1:0] sample (int unsigned channel, bit [IndexW-1:0] index,
                                         output bit underrun);
      underrun = 0;
      if (!active) return '0;
      if (index_diff(index, first_valid) < 0) return '0;
      if (index_diff(index, commit_index) >= 0) begin
        underrun = 1;
        return '0;
      end
      if (!ring.exists(index) || channel >= ring[index].size()) begin
        $error("model: index %0d of stream %0d not kept", index, id);
        return '0;
      end
      return ring[index][channel];
    endfunction

    // everything ever committed, kept over resynchronizations for checking the output
    function logic [SampleW-1:0] written(int unsigned channel, bit [IndexW-1:0] index);
      if (!history.exists(index) || channel >= history[index].size()) return '0;
      return history[index][channel];
    endfunction

    // distance in frames to the nearest recorded gap, large when none
    function int gap_distance(bit [IndexW-1:0] index);
      int best;
      best = 32'h7FFF_FFFF;
      foreach (gap_history_start[g]) begin
        int ahead;
        int behind;
        ahead  = index_diff(gap_history_start[g], index);
        behind = index_diff(index, gap_history_end[g]) + 1;
        if (ahead >= 0 && ahead < best) best = ahead;
        if (behind >= 0 && behind < best) best = behind;
        if (ahead < 0 && behind < 0) best = 0;
      end
      return best;
    endfunction

    // heads that the playout has passed
    function void retire_timestamps(bit [IndexW-1:0] horizon);
      while (ts_queue.size() > 0) begin
        bit [TsIndexW-1:0] head;
        head = ts_queue[0][TsIndexW+DueW-1:DueW];
        if ($signed(head - horizon[TsIndexW-1:0]) > 0) break;
        void'(ts_queue.pop_front());
      end
    endfunction

  endclass

  class bmcr_model;

    // global registers
    bit ctrl_enable;
    bit [StreamW-1:0] ref_shadow;
    bit [StreamW-1:0] ref_active;
    bit [1:0] irq_global;
    bit [1:0] irq_enable;
    bit [CoefAddrW-1:0] coef_index;
    bit [31:0] coef_hold_lo;
    bit [7:0] coef_read_hi;
    bit coef_read_hi_known;
    logic [CoefWordW-1:0] coef_table[CoefTableWords];
    bit coef_written[CoefTableWords];
    bit [31:0] loop_regs[bit [ApbAddrW-1:0]];
    bit loops_ran;

    // stream registers
    stream_config_t shadow[NumStreams];
    stream_config_t active_cfg[NumStreams];
    bit [EventW-1:0] event_enable[NumStreams];
    bit [EventW-1:0] events[NumStreams];
    bit [31:0] late_count[NumStreams];
    bit [31:0] missing_count[NumStreams];
    bit [31:0] discont_count[NumStreams];
    bit commit_refused[NumStreams];
    int unsigned refusal[NumStreams];
    bit played[NumStreams];
    bit resampled[NumStreams];

    bmcr_model_stream streams[NumStreams];

    function new();
      for (int s = 0; s < NumStreams; s++) streams[s] = new(s);
      reset();
    endfunction

    function void reset();
      ctrl_enable = 0;
      ref_shadow = '0;
      ref_active = '0;
      irq_global = '0;
      irq_enable = '0;
      coef_index = '0;
      coef_hold_lo = '0;
      coef_read_hi = '0;
      coef_read_hi_known = 0;
      loop_regs.delete();
      foreach (LoopAddrs[i]) loop_regs[LoopAddrs[i]] = LoopResets[i];
      loops_ran = 0;
      for (int s = 0; s < NumStreams; s++) begin
        shadow[s] = '{default: 0};
        active_cfg[s] = '{default: 0};
        event_enable[s] = '0;
        events[s] = '0;
        late_count[s] = '0;
        missing_count[s] = '0;
        discont_count[s] = '0;
        commit_refused[s] = 0;
        refusal[s] = RefusalNone;
        played[s] = 0;
        resampled[s] = 0;
        streams[s].restart();
        streams[s].channels = 0;
        streams[s].depth = 0;
      end
    endfunction

    // the coefficient memory keeps its contents over a reset
    function void forget_coefficients();
      foreach (coef_written[a]) coef_written[a] = 0;
    endfunction

    // register map
    static function void decode(bit [ApbAddrW-1:0] addr, output reg_access_e access,
                                output bit [31:0] mask, output int stream,
                                output bit [ApbAddrW-1:0] offset);
      access = RegAbsent;
      mask   = '0;
      stream = -1;
      offset = addr;
      if (addr[1:0] != 2'b00) return;
      if (addr >= StreamAddrBase && addr < StreamAddrBase + NumStreams * StreamAddrStride) begin
        stream = (addr - StreamAddrBase) >> 6;
        offset = addr & 12'h03F;
        case (offset)
          OffsetCfg: begin
            access = RegRw;
            mask   = 32'h0003_1F01;
          end
          OffsetBase, OffsetDepth, OffsetFillTarget: begin
            access = RegRw;
            mask   = 32'h0000_3FFF;
          end
          OffsetPacketFrames: begin
            access = RegRw;
            mask   = 32'h0000_00FF;
          end
          OffsetLatency: begin
            access = RegRw;
            mask   = 32'hFFFF_FFFF;
          end
          OffsetEventEnable: begin
            access = RegRw;
            mask   = 32'h0000_03FF;
          end
          OffsetState, OffsetFill, OffsetRatio, OffsetPhaseError: begin
            access = RegRo;
            mask   = 32'hFFFF_FFFF;
          end
          OffsetLateCount, OffsetMissingCount, OffsetDiscontCount: begin
            access = RegClear;
            mask   = 32'hFFFF_FFFF;
          end
          OffsetEvents: begin
            access = RegW1c;
            mask   = 32'h0000_03FF;
          end
          default: access = RegAbsent;
        endcase
        return;
      end
      case (addr)
        AddrId, AddrStatus, AddrServoFreq, AddrServoPhaseError: begin
          access = RegRo;
          mask   = 32'hFFFF_FFFF;
        end
        AddrCtrl: begin
          access = RegRw;
          mask   = 32'h0000_0031;
        end
        AddrCommit: begin
          access = RegWo;
          mask   = 32'h0000_001F;
        end
        AddrIrqStatus: begin
          access = RegW1c;
          mask   = 32'h0000_0003;
        end
        AddrIrqEnable: begin
          access = RegRw;
          mask   = 32'h0000_0003;
        end
        AddrCoefIndex: begin
          access = RegRw;
          mask   = 32'h0000_0FFF;
        end
        AddrCoefDataLo: begin
          access = RegRw;
          mask   = 32'hFFFF_FFFF;
        end
        AddrCoefDataHi: begin
          access = RegRw;
          mask   = 32'h0000_00FF;
        end
        AddrServoAcq, AddrServoTrk, AddrRateShifts: begin
          access = RegRw;
          mask   = 32'h0000_1F1F;
        end
        AddrFillShifts: begin
          access = RegRw;
          mask   = 32'h0000_3F3F;
        end
        AddrLockCount: begin
          access = RegRw;
          mask   = 32'h0000_00FF;
        end
        AddrHoldoverTicks: begin
          access = RegRw;
          mask   = 32'h0000_FFFF;
        end
        AddrLockThreshold, AddrUnlockThreshold, AddrFreqLimit, AddrCodecLatency, AddrFillLimit: begin
          access = RegRw;
          mask   = 32'hFFFF_FFFF;
        end
        default: access = RegAbsent;
      endcase
    endfunction

    static function bit [31:0] strobe_mask(bit [3:0] strb);
      bit [31:0] mask;
      for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
      return mask;
    endfunction

    static function bit [31:0] stream_addr(int unsigned stream, bit [ApbAddrW-1:0] offset);
      return StreamAddrBase + stream * StreamAddrStride + offset;
    endfunction

    static function bit [31:0] config_word(stream_config_t cfg, bit [ApbAddrW-1:0] offset);
      case (offset)
        OffsetCfg: return {14'd0, cfg.rate[1:0], 3'd0, cfg.channels[4:0], 7'd0, cfg.enable};
        OffsetBase: return 32'(cfg.base);
        OffsetDepth: return 32'(cfg.depth);
        OffsetFillTarget: return 32'(cfg.fill_target);
        OffsetPacketFrames: return 32'(cfg.packet_frames);
        OffsetLatency: return cfg.latency_ns;
        default: return '0;
      endcase
    endfunction

    static function stream_config_t set_config_word(stream_config_t cfg, bit [ApbAddrW-1:0] offset,
                                                    bit [31:0] value);
      case (offset)
        OffsetCfg: begin
          cfg.enable = value[0];
          cfg.channels = value[12:8];
          cfg.rate = value[17:16];
        end
        OffsetBase: cfg.base = value[13:0];
        OffsetDepth: cfg.depth = value[13:0];
        OffsetFillTarget: cfg.fill_target = value[13:0];
        OffsetPacketFrames: cfg.packet_frames = value[7:0];
        OffsetLatency: cfg.latency_ns = value;
        default: ;
      endcase
      return cfg;
    endfunction

    // level of irq_o
    function bit irq();
      bit level;
      level = |(irq_global & irq_enable);
      for (int s = 0; s < NumStreams; s++) level |= |(events[s] & event_enable[s]);
      return level;
    endfunction

    // a stream resampled now, whose rate loop runs
    function bit resampled_now(int unsigned stream);
      return ctrl_enable && active_cfg[stream].enable && stream != ref_active;
    endfunction

    // playout events of a stream that has played, and lock changes of one that was resampled,
    // depend on timing and are not predicted
    function bit [EventW-1:0] events_known(int unsigned stream);
      bit [EventW-1:0] known;
      known = '1;
      if (played[stream]) known &= ~PlayoutEventMask;
      if (resampled[stream]) known &= ~LockEventMask;
      return known;
    endfunction

    // streams that may play after an enable or a commit
    function void note_enabled();
      for (int s = 0; s < NumStreams; s++) begin
        if (!ctrl_enable || !active_cfg[s].enable) continue;
        played[s] = 1;
        if (s != ref_active) resampled[s] = 1;
      end
    endfunction

    // irq_o is predicted unless an enabled status bit is left to timing
    function bit irq_known();
      if (irq()) return 1;
      if (irq_enable[0] && loops_ran) return 0;
      for (int s = 0; s < NumStreams; s++) begin
        if (|(event_enable[s] & ~events_known(s))) return 0;
      end
      return 1;
    endfunction

    function bit [3:0] irq_streams();
      bit [3:0] bits;
      for (int s = 0; s < NumStreams; s++) bits[s] = |(events[s] & event_enable[s]);
      return bits;
    endfunction

    // expected read, with the bits that the model predicts
    function void read(bit [ApbAddrW-1:0] addr, output bit [31:0] data, output bit [31:0] known,
                       output bit slverr);
      reg_access_e access;
      bit [31:0] mask;
      int stream;
      bit [ApbAddrW-1:0] offset;
      decode(addr, access, mask, stream, offset);
      data   = '0;
      known  = 32'hFFFF_FFFF;
      slverr = 0;
      if (access == RegAbsent) begin
        slverr = 1;
        return;
      end
      if (stream >= 0) begin
        case (offset)
          OffsetCfg, OffsetBase, OffsetDepth, OffsetFillTarget, OffsetPacketFrames, OffsetLatency:
          data = config_word(shadow[stream], offset);
          OffsetEventEnable: data = 32'(event_enable[stream]);
          OffsetEvents: begin
            data  = 32'(events[stream]);
            known = ~32'(~events_known(stream));
          end
          OffsetLateCount: data = late_count[stream];
          OffsetMissingCount: data = missing_count[stream];
          OffsetDiscontCount: data = discont_count[stream];
          OffsetState: begin
            data  = 32'(refusal[stream]) << 8;
            known = ~32'h0000_0007;
            if (!ctrl_enable || !active_cfg[stream].enable) known = 32'hFFFF_FFFF;
            if (resampled_now(stream)) known[4] = 0;
          end
          OffsetFill: begin
            data  = '0;
            known = played[stream] ? '0 : '1;
          end
          OffsetRatio, OffsetPhaseError: begin
            data  = '0;
            known = resampled_now(stream) ? '0 : '1;
          end
          default: data = '0;
        endcase
        return;
      end
      case (addr)
        AddrId: data = IdReset;
        AddrCtrl: data = {26'd0, ref_shadow, 3'd0, ctrl_enable};
        AddrStatus: begin
          data = {26'd0, ref_active, 3'd0, ctrl_enable};
          if (loops_ran) known = ~32'h0000_000E;
        end
        AddrIrqStatus: begin
          data = {24'd0, irq_streams(), 2'd0, irq_global};
          if (loops_ran && !irq_global[0]) known[0] = 0;
          for (int s = 0; s < NumStreams; s++) begin
            if (!data[4+s] && |(event_enable[s] & ~events_known(s))) known[4+s] = 0;
          end
        end
        AddrIrqEnable: data = 32'(irq_enable);
        AddrCoefIndex: data = 32'(coef_index);
        AddrCoefDataLo: begin
          data = coef_table[coef_index][31:0];
          if (!coef_written[coef_index]) known = '0;
        end
        AddrCoefDataHi: begin
          data = 32'(coef_read_hi);
          if (!coef_read_hi_known) known = '0;
        end
        AddrServoFreq, AddrServoPhaseError: begin
          data  = '0;
          known = loops_ran ? '0 : '1;
        end
        AddrFreqLimit: begin
          data = loop_regs[addr];
          if (data > FreqLimitMax) data = FreqLimitMax;
        end
        default: begin
          if (loop_regs.exists(addr)) data = loop_regs[addr];
        end
      endcase
    endfunction

    // state change of a read
    function void read_effect(bit [ApbAddrW-1:0] addr);
      if (addr == AddrCoefDataLo) begin
        coef_read_hi = coef_table[coef_index][39:32];
        coef_read_hi_known = coef_written[coef_index];
      end else if (addr == AddrCoefDataHi) begin
        coef_index++;
      end
    endfunction

    // a write, with its pslverr
    function bit write(bit [ApbAddrW-1:0] addr, bit [31:0] wdata, bit [3:0] strb = 4'hF);
      reg_access_e access;
      bit [31:0] mask;
      bit [31:0] lanes;
      int stream;
      bit [ApbAddrW-1:0] offset;
      bit [31:0] old_value;
      bit [31:0] new_value;
      decode(addr, access, mask, stream, offset);
      lanes = strobe_mask(strb);
      if (access == RegAbsent || access == RegRo) return 1;
      if (stream >= 0) begin
        case (access)
          RegRw: begin
            if (offset == OffsetEventEnable) begin
              event_enable[stream] = (event_enable[stream] & ~lanes[EventW-1:0]) |
                  (wdata[EventW-1:0] & lanes[EventW-1:0]);
            end else begin
              old_value = config_word(shadow[stream], offset);
              new_value = (old_value & ~lanes) | (wdata & lanes & mask);
              shadow[stream] = set_config_word(shadow[stream], offset, new_value);
            end
          end
          RegClear: begin
            case (offset)
              OffsetLateCount: late_count[stream] = '0;
              OffsetMissingCount: missing_count[stream] = '0;
              default: discont_count[stream] = '0;
            endcase
          end
          RegW1c:  events[stream] &= ~(wdata[EventW-1:0] & lanes[EventW-1:0]);
          default: ;
        endcase
        return 0;
      end
      case (addr)
        AddrCtrl: begin
          bit old_enable;
          old_enable = ctrl_enable;
          if (lanes[0]) begin
            ctrl_enable = wdata[0];
            ref_shadow  = wdata[5:4];
          end
          if (!old_enable && ctrl_enable) begin
            for (int s = 0; s < NumStreams; s++) commit_stream(s, 1);
            ref_active = ref_shadow;
            loops_ran  = 1;
          end
          note_enabled();
          if (old_enable && !ctrl_enable) begin
            for (int s = 0; s < NumStreams; s++) streams[s].restart();
          end
        end
        AddrCommit: begin
          if (lanes[0] && ctrl_enable) begin
            for (int s = 0; s < NumStreams; s++) if (wdata[s]) commit_stream(s, 0);
            if (wdata[4]) ref_active = ref_shadow;
            note_enabled();
          end
        end
        AddrIrqStatus:  irq_global &= ~(wdata[1:0] & lanes[1:0]);
        AddrIrqEnable:  irq_enable = (irq_enable & ~lanes[1:0]) | (wdata[1:0] & lanes[1:0]);
        AddrCoefIndex:  coef_index = (coef_index & ~lanes[11:0]) | (wdata[11:0] & lanes[11:0]);
        AddrCoefDataLo: coef_hold_lo = (coef_hold_lo & ~lanes) | (wdata & lanes);
        AddrCoefDataHi: begin
          coef_table[coef_index]   = {wdata[7:0], coef_hold_lo};
          coef_written[coef_index] = 1;
          coef_index++;
        end
        default: begin
          if (loop_regs.exists(addr)) begin
            loop_regs[addr] = (loop_regs[addr] & ~lanes) | (wdata & lanes & mask);
          end
        end
      endcase
      return 0;
    endfunction

    // partition of an accepted configuration
    static function int unsigned partition_end(stream_config_t cfg);
      return cfg.base + cfg.channels * cfg.depth;
    endfunction

    static function bit partitions_overlap(stream_config_t a, stream_config_t b);
      return a.base < partition_end(b) && b.base < partition_end(a);
    endfunction

    // Reason of a refusal, the first that applies. The enable commit checks a stream against
    // the streams before it in the same commit, a COMMIT against every other active stream.
    function int unsigned refusal_reason(int unsigned stream, stream_config_t cfg,
                                         bit enable_commit);
      if (!cfg.enable) return RefusalNone;
      if (cfg.rate > 2) return RefusalRate;
      if (cfg.channels == 0 || cfg.channels > PortSlots / frames_per_rate(cfg.rate))
        return RefusalChannels;
      if (cfg.depth < cfg.fill_target + MarginFrames + cfg.packet_frames) return RefusalDepth;
      if (partition_end(cfg) > RingWords) return RefusalFit;
      for (int other = 0; other < NumStreams; other++) begin
        if (other == stream || !active_cfg[other].enable) continue;
        if (enable_commit && other > int'(stream)) continue;
        if (partitions_overlap(cfg, active_cfg[other])) return RefusalOverlap;
      end
      return RefusalNone;
    endfunction

    function bit partition_ok(int unsigned stream, stream_config_t cfg, bit enable_commit = 0);
      return refusal_reason(stream, cfg, enable_commit) == RefusalNone;
    endfunction

    // a refused stream stops and keeps its other active fields, so it holds no partition
    function void commit_stream(int unsigned stream, bit enable_commit);
      int unsigned reason;
      reason = refusal_reason(stream, shadow[stream], enable_commit);
      refusal[stream] = reason;
      if (reason == RefusalNone) begin
        active_cfg[stream] = shadow[stream];
        commit_refused[stream] = 0;
        streams[stream].restart();
        streams[stream].channels = shadow[stream].channels;
        streams[stream].depth = shadow[stream].depth;
      end else begin
        active_cfg[stream].enable = 0;
        commit_refused[stream] = 1;
        events[stream][EventCommitError] = 1;
        streams[stream].restart();
      end
    endfunction

    // no two enabled active partitions share a word
    function bit partitions_disjoint();
      for (int a = 0; a < NumStreams; a++) begin
        for (int b = a + 1; b < NumStreams; b++) begin
          if (active_cfg[a].enable && active_cfg[b].enable &&
              partitions_overlap(active_cfg[a], active_cfg[b]))
            return 0;
        end
      end
      return 1;
    endfunction

    function void raise_event(int unsigned stream, int unsigned bit_index);
      events[stream][bit_index] = 1;
    endfunction

    static function bit [31:0] count_up(bit [31:0] value);
      return (value == 32'hFFFF_FFFF) ? value : value + 1;
    endfunction

    // ingress decision and writes of one packet
    function packet_result_t packet(int unsigned stream, bit [IndexW-1:0] first_index,
                                    bit [31:0] pres_time, logic [SampleW-1:0] beats[],
                                    bit [63:0] now_ns, play_view_t play);
      packet_result_t result;
      bmcr_model_stream st;
      stream_config_t cfg;
      int d;
      int unsigned frames;
      bit ramp_passed;
      st = streams[stream];
      cfg = active_cfg[stream];
      result = '{
          rule: 0,
          action: PktDrop,
          events: '0,
          extended_ns: '0,
          due_ns: '0,
          frames_written: 0,
          gap_frames: 0,
          gap_merged: 0,
          cut: 0,
          timestamp_pushed: 0,
          timestamp_dropped: 0
      };
      result.extended_ns = extend_time(pres_time, now_ns);
      result.due_ns = result.extended_ns + cfg.latency_ns;

      // classification
      if (!ctrl_enable || !cfg.enable) begin
        result.rule = 1;
        result.events[EventMalformed] = 1;
      end else if (result.due_ns <= now_ns) begin
        result.rule = 2;
        result.events[EventLate] = 1;
      end else if (!st.active) begin
        result.rule   = 3;
        result.action = PktStart;
      end else begin
        d = index_diff(first_index, st.commit_index);
        if (d < -int'(cfg.depth) || d >= int'(cfg.depth)) begin
          result.rule = 4;
          result.action = PktResync;
          result.events[EventDiscont] = 1;
        end else if (d < 0 && play.valid && index_diff(first_index, play.horizon) <= 0) begin
          result.rule = 5;
          result.events[EventLate] = 1;
        end else if (d < 0) begin
          result.rule = 6;
          result.events[EventDiscont] = 1;
        end else if (d > 0) begin
          result.rule   = 7;
          result.action = PktGap;
        end else begin
          result.rule   = 8;
          result.action = PktAccept;
        end
      end

      // restart
      if (result.action == PktStart || result.action == PktResync) begin
        st.anchor(first_index);
        st.gap_history_start.delete();
        st.gap_history_end.delete();
        st.channels = cfg.channels;
        st.depth = cfg.depth;
        play.valid = 0;
      end

      // first beat overrun test, made only while the stream plays
      if (play.valid && result.action != PktDrop && index_diff(
              first_index, play.tail
          ) >= int'(cfg.depth)) begin
        result.events[EventOverrun] = 1;
        result.action = PktDrop;
      end

      // A gap merges into the recorded one until the playout, at tail + 31, has passed its end
      // and ramp. A record that the playout has passed is forgotten.
      ramp_passed = play.valid && st.gap_valid &&
          index_diff(play.tail + HistoryTaps, st.gap_end + MuteShift) >= 0;
      if (ramp_passed && result.action != PktGap) st.gap_valid = 0;

      // gap fill
      if (result.action == PktGap) begin
        logic [SampleW-1:0] zero_frame[];
        zero_frame = new[cfg.channels];
        foreach (zero_frame[c]) zero_frame[c] = '0;
        result.events[EventMissing] = 1;
        if (st.gap_valid && (!ramp_passed || st.commit_index == st.gap_end)) begin
          result.gap_merged = 1;
          st.gap_end = first_index;
          st.gap_history_end[st.gap_history_end.size()-1] = first_index;
        end else begin
          st.gap_valid = 1;
          st.gap_start = st.commit_index;
          st.gap_end = first_index;
          st.gap_history_start.push_back(st.commit_index);
          st.gap_history_end.push_back(first_index);
        end
        while (st.commit_index != first_index) begin
          st.commit_frame(zero_frame);
          result.gap_frames++;
        end
      end

      // frames
      if (cfg.channels != 0) frames = beats.size() / cfg.channels;
      else frames = 0;
      if (result.action != PktDrop) begin
        if (beats.size() != frames * cfg.channels) result.events[EventMalformed] = 1;
        for (int unsigned k = 0; k < frames; k++) begin
          logic [SampleW-1:0] frame [];
          bit   [ IndexW-1:0] index;
          index = first_index + k;
          if (play.valid && index_diff(index, play.tail) >= int'(cfg.depth)) begin
            result.events[EventOverrun] = 1;
            result.cut = 1;
            break;
          end
          frame = new[cfg.channels];
          foreach (frame[c]) frame[c] = beats[k*cfg.channels+c];
          st.commit_frame(frame);
          result.frames_written++;
        end
        if (result.frames_written > 0) begin
          st.first_due[first_index] = result.due_ns;
          if (st.ts_queue.size() < TsQueueDepth) begin
            st.ts_queue.push_back({first_index[TsIndexW-1:0], result.due_ns[DueW-1:0]});
            result.timestamp_pushed = 1;
          end else begin
            result.timestamp_dropped = 1;
          end
        end
      end

      // reporting
      for (int b = 0; b < EventW; b++) if (result.events[b]) events[stream][b] = 1;
      if (result.events[EventLate]) late_count[stream] = count_up(late_count[stream]);
      if (result.events[EventMissing]) missing_count[stream] = count_up(missing_count[stream]);
      if (result.events[EventDiscont]) discont_count[stream] = count_up(discont_count[stream]);
      return result;
    endfunction

    // a time step empties every timestamp queue and sets TIME_STEP
    function void time_step();
      for (int s = 0; s < NumStreams; s++) streams[s].ts_queue.delete();
      irq_global[1] = 1;
    endfunction

    static function string describe(packet_result_t result);
      return $sformatf(
          "rule %0d action %s events %03h written %0d gap %0d%s cut %0b ts %0b",
          result.rule,
          result.action.name(),
          result.events,
          result.frames_written,
          result.gap_frames,
          result.gap_merged ? " merged" : "",
          result.cut,
          result.timestamp_pushed
      );
    endfunction
  endclass

endpackage
