module bmcr_regs_stream
  import bmcr_pkg::*;
#(
    parameter  int unsigned WordW    = 4,
    localparam int unsigned Words    = 2 ** WordW,
    localparam int unsigned RefusalW = 3
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 write_i,
    input  logic                [     WordW-1:0] word_i,
    input  logic                [  ApbDataW-1:0] wdata_i,
    input  logic                [ApbDataW/8-1:0] strobe_i,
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
    output logic                [  ApbDataW-1:0] words_o      [Words]
);

  localparam int unsigned StrobeW = ApbDataW / 8;
  localparam int unsigned EventW = 10;
  localparam int unsigned CountW = 32;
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
  localparam logic [WordW-1:0] WordLateCount = 4'hC;
  localparam logic [WordW-1:0] WordMissingCount = 4'hD;
  localparam logic [WordW-1:0] WordDiscontCount = 4'hE;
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

  bmcr_stream_ctl_t shadow_q;
  logic [EventW-1:0] event_enable_q;
  logic [EventW-1:0] events_q;
  logic [CountW-1:0] late_count;
  logic [CountW-1:0] missing_count;
  logic [CountW-1:0] discont_count;

  // register words
  always_comb begin
    words_o = '{default: '0};
    words_o[WordCfg] = ApbDataW'(shadow_q.enable) |
        (ApbDataW'(shadow_q.channels) << CfgChannelsLsb) | (ApbDataW'(shadow_q.rate) << CfgRateLsb);
    words_o[WordBase] = ApbDataW'(shadow_q.base);
    words_o[WordDepth] = ApbDataW'(shadow_q.depth);
    words_o[WordFillTarget] = ApbDataW'(shadow_q.fill_target);
    words_o[WordPacketFrames] = ApbDataW'(shadow_q.packet_frames);
    words_o[WordLatency] = shadow_q.latency_ns;
    words_o[WordEventEnable] = ApbDataW'(event_enable_q);
    words_o[WordState] = ApbDataW'(status_i.state) | (ApbDataW'(locked_i) << StateLockBit) |
        (ApbDataW'(refusal_i) << StateRefusalLsb);
    words_o[WordFill] = status_i.fill;
    words_o[WordRatio] = ApbDataW'(status_i.ratio - RatioOne);
    words_o[WordPhaseError] = phase_error_i;
    words_o[WordLateCount] = late_count;
    words_o[WordMissingCount] = missing_count;
    words_o[WordDiscontCount] = discont_count;
    words_o[WordEvents] = ApbDataW'(events_q);
  end

  // shadow configuration
  logic [ApbDataW-1:0] merged;
  logic [ApbDataW-1:0] lanes;

  always_comb begin
    for (int b = 0; b < StrobeW; b++) begin
      lanes[8*b+:8] = {8{strobe_i[b]}};
    end
  end

  assign merged = (wdata_i & lanes) | (words_o[word_i] & ~lanes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
      event_enable_q <= '0;
    end else if (write_i) begin
      unique case (word_i)
        WordCfg: begin
          shadow_q.enable <= merged[0];
          shadow_q.channels <= merged[CfgChannelsLsb+:ChanW];
          shadow_q.rate <= bmcr_rate_e'(merged[CfgRateLsb+:StreamW]);
        end
        WordBase: shadow_q.base <= merged[BufAddrW-1:0];
        WordDepth: shadow_q.depth <= merged[SlotW-1:0];
        WordFillTarget: shadow_q.fill_target <= merged[SlotW-1:0];
        WordPacketFrames: shadow_q.packet_frames <= merged[7:0];
        WordLatency: shadow_q.latency_ns <= merged;
        WordEventEnable: event_enable_q <= merged[EventW-1:0];
        default: ;
      endcase
    end
  end

  // events, set wins over clear
  logic [EventW-1:0] event_set;
  logic [EventW-1:0] event_clear;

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

  assign event_clear = (write_i && word_i == WordEvents) ? EventW'(wdata_i & lanes) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= (events_q & ~event_clear) | event_set;
    end
  end

  // counters, an increment wins over a clear
  bmcr_regs_counter #(
      .Width(CountW)
  ) u_late_count (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .increment_i(ingress_evt_i.late),
      .clear_i    (write_i && word_i == WordLateCount),
      .count_o    (late_count)
  );

  bmcr_regs_counter #(
      .Width(CountW)
  ) u_missing_count (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .increment_i(ingress_evt_i.missing),
      .clear_i    (write_i && word_i == WordMissingCount),
      .count_o    (missing_count)
  );

  bmcr_regs_counter #(
      .Width(CountW)
  ) u_discont_count (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .increment_i(ingress_evt_i.discont),
      .clear_i    (write_i && word_i == WordDiscontCount),
      .count_o    (discont_count)
  );

  assign shadow_o = shadow_q;
  assign irq_o = (events_q & event_enable_q) != '0;

`ifndef SYNTHESIS
  // verilog_format: off
  a_set_wins :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_set != '0 |=> (events_q & $past(event_set)) == $past(event_set));
  // verilog_format: on
`endif

endmodule
