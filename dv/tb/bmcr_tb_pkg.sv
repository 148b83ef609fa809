`timescale 1ns / 1ps

package bmcr_tb_pkg;

  import bmcr_pkg::*;

  // time scale
  // The simulator's core period is 2.604 ns while local time advances by the exact 2.6041666 ns,
  // so every free-running oscillator is scaled by SimPerLocalNs to stay on the local-time scale.
  localparam real CorePeriodNs = 2.604;
  localparam real NominalIncrementReal = 65536.0 * 1.0e9 / 384.0e6;
  localparam logic [31:0] NominalIncrement = 32'd170667;
  localparam real NominalIncrementNs = 170667.0 / 65536.0;
  localparam real SimPerLocalNs = CorePeriodNs / NominalIncrementNs;
  localparam real BclkHz = 24.576e6;
  localparam int unsigned BitsPerPeriod = 512;
  localparam int unsigned SlotBits = 32;
  localparam int unsigned HistoryDepth = 8192;

  // register map
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegCommit = 12'h008;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h010;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h014;
  localparam logic [ApbAddrW-1:0] RegCoefIndex = 12'h020;
  localparam logic [ApbAddrW-1:0] RegCoefDataLo = 12'h024;
  localparam logic [ApbAddrW-1:0] RegCoefDataHi = 12'h028;
  localparam logic [ApbAddrW-1:0] RegServoAcq = 12'h040;
  localparam logic [ApbAddrW-1:0] RegServoTrk = 12'h044;
  localparam logic [ApbAddrW-1:0] RegLockThreshold = 12'h048;
  localparam logic [ApbAddrW-1:0] RegUnlockThreshold = 12'h04C;
  localparam logic [ApbAddrW-1:0] RegLockCount = 12'h050;
  localparam logic [ApbAddrW-1:0] RegHoldoverTicks = 12'h054;
  localparam logic [ApbAddrW-1:0] RegFreqLimit = 12'h058;
  localparam logic [ApbAddrW-1:0] RegCodecLatency = 12'h05C;
  localparam logic [ApbAddrW-1:0] RegRateShifts = 12'h060;
  localparam logic [ApbAddrW-1:0] RegFillShifts = 12'h064;
  localparam logic [ApbAddrW-1:0] RegFillLimit = 12'h068;
  localparam logic [ApbAddrW-1:0] RegServoFreq = 12'h070;
  localparam logic [ApbAddrW-1:0] RegServoPhaseError = 12'h074;

  localparam logic [ApbAddrW-1:0] StreamRegBase = 12'h100;
  localparam logic [ApbAddrW-1:0] StreamRegStride = 12'h040;
  localparam logic [ApbAddrW-1:0] RegCfg = 12'h00;
  localparam logic [ApbAddrW-1:0] RegBase = 12'h04;
  localparam logic [ApbAddrW-1:0] RegDepth = 12'h08;
  localparam logic [ApbAddrW-1:0] RegFillTarget = 12'h0C;
  localparam logic [ApbAddrW-1:0] RegPacketFrames = 12'h10;
  localparam logic [ApbAddrW-1:0] RegLatency = 12'h14;
  localparam logic [ApbAddrW-1:0] RegEventEnable = 12'h18;
  localparam logic [ApbAddrW-1:0] RegState = 12'h20;
  localparam logic [ApbAddrW-1:0] RegFill = 12'h24;
  localparam logic [ApbAddrW-1:0] RegRatio = 12'h28;
  localparam logic [ApbAddrW-1:0] RegPhaseError = 12'h2C;
  localparam logic [ApbAddrW-1:0] RegLateCount = 12'h30;
  localparam logic [ApbAddrW-1:0] RegMissingCount = 12'h34;
  localparam logic [ApbAddrW-1:0] RegDiscontCount = 12'h38;
  localparam logic [ApbAddrW-1:0] RegEvents = 12'h3C;

  localparam logic [31:0] IdValue = 32'h424D_4352;

  // EVENTS bits
  localparam int unsigned EvLate = 0;
  localparam int unsigned EvMissing = 1;
  localparam int unsigned EvDiscont = 2;
  localparam int unsigned EvMalformed = 3;
  localparam int unsigned EvOverrun = 4;
  localparam int unsigned EvUnderrun = 5;
  localparam int unsigned EvPortUnderrun = 6;
  localparam int unsigned EvGroupMissed = 7;
  localparam int unsigned EvLockChange = 8;
  localparam int unsigned EvCommitError = 9;
  localparam logic [31:0] EventsAll = 32'h3FF;

  // STATUS bits
  localparam int unsigned StatusEnabled = 0;
  localparam int unsigned StatusCommitBusy = 3;

  function automatic logic [ApbAddrW-1:0] stream_reg(int unsigned stream,
                                                     logic [ApbAddrW-1:0] offset);
    return StreamRegBase + ApbAddrW'(stream) * StreamRegStride + offset;
  endfunction

  // rates
  function automatic int unsigned rate_hz(bmcr_rate_e rate);
    case (rate)
      Rate96k:  return 96_000;
      Rate192k: return 192_000;
      default:  return 48_000;
    endcase
  endfunction

  function automatic int unsigned frame_bits(bmcr_rate_e rate);
    return BitsPerPeriod / frames_per_group(rate);
  endfunction

  function automatic int unsigned frame_slots(bmcr_rate_e rate);
    return frame_bits(rate) / SlotBits;
  endfunction

  // sample code of the integrity streams: marker 01, stream, channel, low 16 index bits
  function automatic logic [SampleW-1:0] sample_code(int unsigned stream, int unsigned channel,
                                                     logic [IndexW-1:0] index);
    return {2'b01, 2'(stream), 4'(channel), index[15:0]};
  endfunction

  function automatic bit code_matches(logic [SampleW-1:0] value, int unsigned stream,
                                      int unsigned channel);
    return value[23:22] == 2'b01 && value[21:20] == 2'(stream) && value[19:16] == 4'(channel);
  endfunction

  function automatic logic [SampleW-1:0] mute(logic [SampleW-1:0] value, int unsigned shift);
    if (shift >= MuteShift) return '0;
    return SampleW'($signed(value) >>> shift);
  endfunction

  // time arithmetic, local time in 2^-16 ns
  function automatic logic [LocalTimeW-1:0] ns_to_local(longint ns);
    return LocalTimeW'(ns) << FracW;
  endfunction

  function automatic real local_diff_ns(logic [LocalTimeW-1:0] a, logic [LocalTimeW-1:0] b);
    logic signed [LocalTimeW-1:0] difference;
    difference = $signed(a - b);
    return real'(difference) / 65536.0;
  endfunction

  function automatic logic [LocalTimeW-1:0] local_add_ns(logic [LocalTimeW-1:0] base, real ns);
    logic signed [LocalTimeW-1:0] offset;
    offset = LocalTimeW'(longint'(ns * 65536.0));
    return base + offset;
  endfunction

  // check modes of a codec port
  typedef enum int {
    PortUnchecked,
    PortSilent,
    PortIntegrity,
    PortModel
  } port_mode_e;

  // talker payloads
  typedef enum int {
    PayloadCode,
    PayloadRandom,
    PayloadTone,
    PayloadPositive
  } payload_e;

  // one-shot packet faults
  typedef enum int {
    FaultNone,
    FaultSkip,
    FaultRepeat,
    FaultTruncate,
    FaultLate,
    FaultWrongStream
  } fault_e;

  // shadow configuration of one stream
  typedef struct {
    bit enable;
    int unsigned channels;
    bmcr_rate_e rate;
    int unsigned base;
    int unsigned depth;
    int unsigned fill_target;
    int unsigned packet_frames;
    int unsigned latency_ns;
  } stream_cfg_t;

  // talker settings
  typedef struct {
    bit enable;
    payload_e payload;
    real drift_ppm;
    int unsigned frames;
    logic [IndexW-1:0] first_index;
    real transit_ns;
    real jitter_ns;
    int unsigned burst;
    real tone_hz;
    real tone_amplitude;
    // core cycles from one beat of a packet to the next, 0 for back to back
    int unsigned beat_pace;
  } talker_cfg_t;

  // servo and loop registers written at bring-up
  typedef struct {
    logic [31:0] servo_acq;
    logic [31:0] servo_trk;
    logic [31:0] lock_threshold;
    logic [31:0] unlock_threshold;
    logic [31:0] lock_count;
    logic [31:0] holdover_ticks;
    logic [31:0] freq_limit;
    logic [31:0] codec_latency_ns;
    logic [31:0] rate_shifts;
    logic [31:0] fill_shifts;
    logic [31:0] fill_limit;
  } global_cfg_t;

  function automatic stream_cfg_t stream_off();
    stream_cfg_t cfg;
    cfg.enable = 0;
    cfg.channels = 0;
    cfg.rate = Rate48k;
    cfg.base = 0;
    cfg.depth = 0;
    cfg.fill_target = 0;
    cfg.packet_frames = 0;
    cfg.latency_ns = 0;
    return cfg;
  endfunction

  function automatic stream_cfg_t stream_on(
      int unsigned channels, bmcr_rate_e rate, int unsigned base, int unsigned depth,
      int unsigned fill_target, int unsigned packet_frames, int unsigned latency_ns);
    stream_cfg_t cfg;
    cfg.enable = 1;
    cfg.channels = channels;
    cfg.rate = rate;
    cfg.base = base;
    cfg.depth = depth;
    cfg.fill_target = fill_target;
    cfg.packet_frames = packet_frames;
    cfg.latency_ns = latency_ns;
    return cfg;
  endfunction

  function automatic global_cfg_t global_default();
    global_cfg_t cfg;
    cfg.servo_acq = {19'd0, 5'd12, 3'd0, 5'd4};
    cfg.servo_trk = {19'd0, 5'd18, 3'd0, 5'd8};
    cfg.lock_threshold = 32'd100 << FracW;
    cfg.unlock_threshold = 32'd1000 << FracW;
    cfg.lock_count = 32'd8;
    cfg.holdover_ticks = 32'd64;
    cfg.freq_limit = 32'd4_294_967;
    cfg.codec_latency_ns = '0;
    cfg.rate_shifts = {19'd0, 5'd16, 3'd0, 5'd8};
    cfg.fill_shifts = {18'd0, 6'd20, 2'd0, 6'd16};
    cfg.fill_limit = 32'd1000 << FracW;
    return cfg;
  endfunction

  function automatic talker_cfg_t talker_default(payload_e payload, int unsigned frames,
                                                 logic [IndexW-1:0] first_index);
    talker_cfg_t cfg;
    cfg.enable = 1;
    cfg.payload = payload;
    cfg.drift_ppm = 0.0;
    cfg.frames = frames;
    cfg.first_index = first_index;
    cfg.transit_ns = 150_000.0;
    cfg.jitter_ns = 2_000.0;
    cfg.burst = 1;
    cfg.tone_hz = 997.0;
    cfg.tone_amplitude = 0.89;
    cfg.beat_pace = 0;
    return cfg;
  endfunction

  // seeded generator, the same sequence in every simulator
  class bmcr_rng;
    logic [63:0] state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'd1;
      void'(next());
      void'(next());
    endfunction

    function logic [63:0] next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned below(int unsigned limit);
      logic [63:0] value;
      if (limit == 0) return 0;
      value = next();
      return int'(value[63:32] % limit);
    endfunction

    function int range(int low, int high);
      return low + int'(below(int'(high - low + 1)));
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function real uniform();
      logic [63:0] value;
      value = next();
      return real'(value[63:11]) / 9007199254740992.0;
    endfunction
  endclass

  // Check and failure counts live in a class so that the APB host and the module share them. Class
  // methods are called rather than copied into every caller, which keeps the compiled testbench small.
  class bmcr_tb_log;
    static longint unsigned checks;
    static int unsigned errors;
    static int unsigned max_reports = 30;

    static function void fail(string message);
      errors++;
      if (errors <= max_reports) $error("[%0t] %s", $realtime, message);
    endfunction

    static function void check(bit condition, string message);
      checks++;
      if (!condition) fail(message);
    endfunction
  endclass

  // APB host, one transfer at a time
  class bmcr_apb_host;
    virtual bmcr_tb_apb_if bus;
    bmcr_rng rng;
    int unsigned timeout;
    bit busy;

    function new(virtual bmcr_tb_apb_if bus, bmcr_rng rng);
      this.bus = bus;
      this.rng = rng;
      timeout = 2000;
      busy = 1'b0;
      bus.req = '0;
    endfunction

    task transfer(logic [ApbAddrW-1:0] addr, bit write, logic [31:0] wdata, logic [3:0] strb,
                  bit expect_error, output logic [31:0] rdata);
      int unsigned waited;
      @(posedge bus.clk);
      while (busy) @(posedge bus.clk);
      busy = 1'b1;
      bus.req.paddr <= addr;
      bus.req.psel <= 1'b1;
      bus.req.penable <= 1'b0;
      bus.req.pwrite <= write;
      bus.req.pwdata <= write ? wdata : 32'(rng.next());
      bus.req.pstrb <= write ? strb : 4'h0;
      bus.req.pprot <= 3'(rng.next());
      @(posedge bus.clk);
      bus.req.penable <= 1'b1;
      waited = 0;
      @(posedge bus.clk);
      while (bus.rsp.pready !== 1'b1) begin
        waited++;
        if (waited > timeout) begin
          bmcr_tb_log::fail($sformatf(
                            "APB %s 0x%03h: no pready after %0d cycles",
                            write ? "write" : "read",
                            addr,
                            waited
                            ));
          break;
        end
        @(posedge bus.clk);
      end
      rdata = bus.rsp.prdata;
      bmcr_tb_log::check(bus.rsp.pslverr === expect_error, $sformatf(
                         "APB %s 0x%03h: pslverr %b, expected %b",
                         write ? "write" : "read",
                         addr,
                         bus.rsp.pslverr,
                         expect_error
                         ));
      if (!write && !expect_error)
        bmcr_tb_log::check(!$isunknown(rdata), $sformatf(
                           "APB read 0x%03h: unknown data %h", addr, rdata));
      bus.req.psel <= 1'b0;
      bus.req.penable <= 1'b0;
      busy = 1'b0;
    endtask
  endclass

  // one AXI4-Stream packet
  class bmcr_packet;
    int unsigned stream;
    logic [StreamW-1:0] tuser_stream;
    logic [IndexW-1:0] first_index;
    logic [63:0] pres_ns;
    int unsigned frames;
    int unsigned channels;
    longint unsigned first_frame;
    logic [SampleW-1:0] beats[$];
    logic [LocalTimeW-1:0] first_beat_time;
    logic [LocalTimeW-1:0] last_beat_time;
    // published playout view of the packet's stream while its first beat was taken
    bit play_seen;
    bmcr_play_pub_t play;
    longint unsigned play_low_cycles;
  endclass

  // one decoded codec frame
  class bmcr_codec_frame;
    int unsigned port;
    int unsigned number;
    logic [LocalTimeW-1:0] start;
    int unsigned bits;
    logic [31:0] word[16];

    function logic [SampleW-1:0] sample (int unsigned slot);
      return word[slot][31:8];
    endfunction

    function logic [7:0] pad(int unsigned slot);
      return word[slot][7:0];
    endfunction
  endclass

endpackage
