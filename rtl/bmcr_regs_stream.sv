module bmcr_regs_stream
  import bmcr_pkg::*;
#(
    parameter  int unsigned WordW    = 4,
    localparam int unsigned RefusalW = 3
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 write_i,
    input  logic                [     WordW-1:0] word_i,
    input  logic                [  ApbDataW-1:0] wdata_i,
    input  logic                [ApbDataW/8-1:0] strobe_i,
    input  logic                [     WordW-1:0] read_word_i,
    input  bmcr_ingress_evt_t                    ingress_evt_i,
    input  bmcr_sched_evt_t                      sched_evt_i,
    input  logic                                 refuse_i,
    input  logic                [  RefusalW-1:0] refusal_i,
    input  bmcr_stream_status_t                  status_i,
    input  logic                                 locked_i,
    input  logic                                 lock_change_i,
    input  logic signed         [    ErrorW-1:0] phase_error_i,
    output bmcr_stream_ctl_t                     shadow_o,
    output logic                                 irq_o,
    output logic                [  ApbDataW-1:0] rdata_o
);

  localparam int unsigned StrobeW = ApbDataW / 8;
  localparam int unsigned EventW = 10;
  localparam int unsigned CfgChannelsLsb = 8;
  localparam int unsigned CfgRateLsb = 16;
  localparam int unsigned StateLockBit = 4;
  localparam int unsigned StateRefusalLsb = 8;

  // word offsets within the stream page
  localparam logic [WordW-1:0] WordCfg = 4'h0;
  localparam logic [WordW-1:0] WordBase = 4'h1;
  localparam logic [WordW-1:0] WordDepth = 4'h2;
  localparam logic [WordW-1:0] WordFillTarget = 4'h3;
  localparam logic [WordW-1:0] WordPacketFrames = 4'h4;
  localparam logic [WordW-1:0] WordLatency = 4'h5;
  localparam logic [WordW-1:0] WordEventEnable = 4'h6;
  localparam logic [WordW-1:0] WordState = 4'h8;
  localparam logic [WordW-1:0] WordFill = 4'h9;
  localparam logic [WordW-1:0] WordRatio = 4'hA;
  localparam logic [WordW-1:0] WordPhaseError = 4'hB;
  localparam logic [WordW-1:0] WordEvents = 4'hF;

  // event bits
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

  function automatic logic [ApbDataW-1:0] merge_lanes(
      logic [ApbDataW-1:0] old_word, logic [ApbDataW-1:0] new_word, logic [StrobeW-1:0] strobe);
    logic [ApbDataW-1:0] merged;
    for (int b = 0; b < StrobeW; b++) begin
      merged[8*b+:8] = strobe[b] ? new_word[8*b+:8] : old_word[8*b+:8];
    end
    return merged;
  endfunction

  bmcr_stream_ctl_t shadow;
  logic [EventW-1:0] event_enable;
  logic [EventW-1:0] events_q;

  // shadow configuration and event enables
  logic [ApbDataW-1:0] cfg_word;
  logic [ApbDataW-1:0] base_word;
  logic [ApbDataW-1:0] depth_word;
  logic [ApbDataW-1:0] fill_target_word;
  logic [ApbDataW-1:0] packet_frames_word;
  logic [ApbDataW-1:0] latency_word;
  logic [ApbDataW-1:0] event_enable_word;

  bmcr_regs_word #(
      .Mask(32'h0003_1F01)
  ) u_cfg (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .write_i (write_i && word_i == WordCfg),
      .strobe_i(strobe_i),
      .wdata_i (wdata_i),
      .value_o (cfg_word)
  );

  bmcr_regs_word #(
      .Mask(32'h0000_3FFF)
  ) u_base (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .write_i (write_i && word_i == WordBase),
      .strobe_i(strobe_i),
      .wdata_i (wdata_i),
      .value_o (base_word)
  );

  bmcr_regs_word #(
      .Mask(32'h0000_3FFF)
  ) u_depth (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .write_i (write_i && word_i == WordDepth),
      .strobe_i(strobe_i),
      .wdata_i (wdata_i),
      .value_o (depth_word)
  );

  bmcr_regs_word #(
      .Mask(32'h0000_3FFF)
  ) u_fill_target (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .write_i (write_i && word_i == WordFillTarget),
      .strobe_i(strobe_i),
      .wdata_i (wdata_i),
      .value_o (fill_target_word)
  );

  bmcr_regs_word #(
      .Mask(32'h0000_00FF)
  ) u_packet_frames (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .write_i (write_i && word_i == WordPacketFrames),
      .strobe_i(strobe_i),
      .wdata_i (wdata_i),
      .value_o (packet_frames_word)
  );

  bmcr_regs_word #(
      .Mask(32'hFFFF_FFFF)
  ) u_latency (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .write_i (write_i && word_i == WordLatency),
      .strobe_i(strobe_i),
      .wdata_i (wdata_i),
      .value_o (latency_word)
  );

  bmcr_regs_word #(
      .Mask(32'h0000_03FF)
  ) u_event_enable (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .write_i (write_i && word_i == WordEventEnable),
      .strobe_i(strobe_i),
      .wdata_i (wdata_i),
      .value_o (event_enable_word)
  );

  assign shadow.enable = cfg_word[0];
  assign shadow.channels = cfg_word[CfgChannelsLsb+:ChanW];
  assign shadow.rate = bmcr_rate_e'(cfg_word[CfgRateLsb+:StreamW]);
  assign shadow.base = base_word[BufAddrW-1:0];
  assign shadow.depth = depth_word[SlotW-1:0];
  assign shadow.fill_target = fill_target_word[SlotW-1:0];
  assign shadow.packet_frames = packet_frames_word[7:0];
  assign shadow.latency_ns = latency_word;
  assign event_enable = event_enable_word[EventW-1:0];

  // events, set wins over clear
  logic [EventW-1:0] event_set;
  logic [EventW-1:0] event_clear;
  logic [EventW-1:0] clear_lanes;

  always_comb begin
    event_set = '0;
    event_set[EvLate] = ingress_evt_i.late;
    event_set[EvMissing] = ingress_evt_i.missing;
    event_set[EvDiscont] = ingress_evt_i.discont;
    event_set[EvMalformed] = ingress_evt_i.malformed;
    event_set[EvOverrun] = ingress_evt_i.overrun;
    event_set[EvUnderrun] = sched_evt_i.underrun;
    event_set[EvPortUnderrun] = sched_evt_i.port_underrun;
    event_set[EvGroupMissed] = sched_evt_i.group_missed;
    event_set[EvLockChange] = lock_change_i;
    event_set[EvCommitError] = refuse_i;
  end

  assign clear_lanes = EventW'(merge_lanes('0, wdata_i, strobe_i));
  assign event_clear = (write_i && word_i == WordEvents) ? clear_lanes : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= (events_q & ~event_clear) | event_set;
    end
  end

  // The rate estimator clears the lock a cycle after the stream stops playing,
  // so the lock is masked to read zero next to a state that is not playing.
  logic playing;

  assign playing = status_i.state == StPlaying;

  // page word for the read path; the counters are read from the counter array
  always_comb begin
    unique case (read_word_i)
      WordCfg: rdata_o = cfg_word;
      WordBase: rdata_o = base_word;
      WordDepth: rdata_o = depth_word;
      WordFillTarget: rdata_o = fill_target_word;
      WordPacketFrames: rdata_o = packet_frames_word;
      WordLatency: rdata_o = latency_word;
      WordEventEnable: rdata_o = event_enable_word;
      WordState: begin
        rdata_o = ApbDataW'(status_i.state) | (ApbDataW'(locked_i && playing) << StateLockBit) |
            (ApbDataW'(refusal_i) << StateRefusalLsb);
      end
      WordFill: rdata_o = status_i.fill;
      // one is 2^32, so the low bits of the ratio are the ratio minus one
      WordRatio: rdata_o = status_i.ratio[ApbDataW-1:0];
      WordPhaseError: rdata_o = phase_error_i;
      WordEvents: rdata_o = ApbDataW'(events_q);
      default: rdata_o = '0;
    endcase
  end

  assign shadow_o = shadow;
  assign irq_o = (events_q & event_enable) != '0;

  logic unused_ratio;

  assign unused_ratio = ^status_i.ratio[RatioW-1:ApbDataW];

`ifndef SYNTHESIS
  // verilog_format: off
  a_set_wins :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_set != '0 |=> (events_q & $past(event_set)) == $past(event_set));
  // verilog_format: on
`endif

endmodule
