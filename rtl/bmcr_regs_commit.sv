module bmcr_regs_commit
  import bmcr_pkg::*;
#(
    parameter  bmcr_cfg_t   Cfg      = BmcrDefaultCfg,
    localparam int unsigned RefusalW = 3
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  bmcr_stream_ctl_t                  shadow_i    [NumStreams],
    input  logic             [NumStreams-1:0] commit_i,
    input  logic                              sweep_i,
    output bmcr_stream_ctl_t                  active_o    [NumStreams],
    output logic             [NumStreams-1:0] restart_o,
    output logic             [NumStreams-1:0] refuse_o,
    output logic             [  RefusalW-1:0] refusal_o   [NumStreams],
    output logic                              busy_o,
    output logic                              sweep_busy_o
);

  localparam int unsigned SpanW = SlotW + ChanW;
  localparam int unsigned EndW = BufAddrW;
  localparam int unsigned NeedW = SlotW + 1;
  localparam int unsigned StepW = 3;
  localparam logic [SpanW-1:0] BufWords = SpanW'(Cfg.buf_words);
  localparam logic [NeedW-1:0] TapMargin = NeedW'(64);
  localparam logic [StepW-1:0] TopBit = StepW'(ChanW - 1);
  localparam logic [StepW-1:0] LastStream = StepW'(NumStreams - 1);
  localparam logic [ChanW-1:0] MaxChannels48k = ChanW'(16);
  localparam logic [ChanW-1:0] MaxChannels96k = ChanW'(8);
  localparam logic [ChanW-1:0] MaxChannels192k = ChanW'(4);

  // refusal reasons, the first that applies
  typedef enum logic [RefusalW-1:0] {
    RefuseNone     = 3'd0,
    RefuseRate     = 3'd1,
    RefuseChannels = 3'd2,
    RefuseDepth    = 3'd3,
    RefuseFit      = 3'd4,
    RefuseOverlap  = 3'd5
  } refusal_e;

  typedef enum logic [2:0] {
    SeqIdle,
    SeqSpan,
    SeqBase,
    SeqOverlap,
    SeqDecide
  } seq_state_e;

  seq_state_e state_q;
  logic [NumStreams-1:0] pending_q;
  // streams that the enable commit has still to check
  logic [NumStreams-1:0] fresh_q;
  logic [StreamW-1:0] current_q;
  // the checked stream's shadow as it stood at its turn
  bmcr_stream_ctl_t work;
  logic [StepW-1:0] step_q;
  logic [SpanW-1:0] span_end_q;
  logic overlap_q;
  bmcr_stream_ctl_t active[NumStreams];
  // an accepted partition ends inside the buffer
  logic [EndW-1:0] active_end[NumStreams];
  // refused streams, whose active enable reads low
  logic [NumStreams-1:0] stopped_q;
  logic [NumStreams-1:0] enabled;
  logic [NumStreams-1:0] restart_q;
  logic [NumStreams-1:0] refuse_q;
  refusal_e refusal_q[NumStreams];

  function automatic logic channels_ok(logic [ChanW-1:0] channels, bmcr_rate_e rate);
    logic [ChanW-1:0] limit;
    case (rate)
      Rate48k:  limit = MaxChannels48k;
      Rate96k:  limit = MaxChannels96k;
      Rate192k: limit = MaxChannels192k;
      default:  limit = '0;
    endcase
    return (channels != '0) && (channels <= limit);
  endfunction

  // next stream to check
  logic pick_valid;
  logic [StreamW-1:0] pick;
  logic [NumStreams-1:0] taken;

  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int s = NumStreams - 1; s >= 0; s--) begin
      if (pending_q[s]) begin
        pick_valid = 1'b1;
        pick = StreamW'(s);
      end
    end
  end

  assign taken = (state_q == SeqIdle && pick_valid) ? NumStreams'(1) << pick : '0;

  // base + C x D, taking C from its top bit down
  logic channel_bit;
  logic [SpanW-1:0] span_step;

  assign channel_bit = (work.channels & (ChanW'(1) << step_q)) != '0;
  assign span_step   = (span_end_q << 1) + (channel_bit ? SpanW'(work.depth) : '0);

  // overlap with one other stream a cycle
  logic [StreamW-1:0] other;
  logic hit;

  assign other = StreamW'(step_q);
  assign hit = (other != current_q) && enabled[other] && !fresh_q[other] &&
      (work.base < active_end[other]) && (SpanW'(active[other].base) < span_end_q);

  // decision
  logic [NeedW-1:0] depth_needed;
  refusal_e refusal;
  logic accept;

  assign depth_needed = NeedW'(work.fill_target) + TapMargin + NeedW'(work.packet_frames);

  always_comb begin
    refusal = RefuseNone;
    if (!work.enable) begin
      refusal = RefuseNone;
    end else if (work.rate == bmcr_rate_e'(2'd3)) begin
      refusal = RefuseRate;
    end else if (!channels_ok(work.channels, work.rate)) begin
      refusal = RefuseChannels;
    end else if (NeedW'(work.depth) < depth_needed) begin
      refusal = RefuseDepth;
    end else if (span_end_q > BufWords) begin
      refusal = RefuseFit;
    end else if (overlap_q) begin
      refusal = RefuseOverlap;
    end
  end

  assign accept = refusal == RefuseNone;

  // sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SeqIdle;
      current_q <= '0;
      step_q <= '0;
      span_end_q <= '0;
      overlap_q <= 1'b0;
    end else begin
      unique case (state_q)
        SeqIdle: begin
          if (pick_valid) begin
            current_q <= pick;
            step_q <= TopBit;
            span_end_q <= '0;
            overlap_q <= 1'b0;
            state_q <= SeqSpan;
          end
        end
        SeqSpan: begin
          span_end_q <= span_step;
          step_q <= step_q - 1'b1;
          if (step_q == '0) begin
            state_q <= SeqBase;
          end
        end
        SeqBase: begin
          span_end_q <= span_end_q + SpanW'(work.base);
          step_q <= '0;
          state_q <= SeqOverlap;
        end
        SeqOverlap: begin
          overlap_q <= overlap_q || hit;
          step_q <= step_q + 1'b1;
          if (step_q == LastStream) begin
            state_q <= SeqDecide;
          end
        end
        SeqDecide: begin
          state_q <= SeqIdle;
        end
        default: begin
          state_q <= SeqIdle;
        end
      endcase
    end
  end

  // queued commits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      fresh_q   <= '0;
    end else begin
      pending_q <= (pending_q & ~taken) | commit_i;
      if (sweep_i) begin
        fresh_q <= '1;
      end else if (state_q == SeqDecide) begin
        fresh_q[current_q] <= 1'b0;
      end
    end
  end

  // work copy, loaded through its own clock gate when a turn starts
  logic work_clk;

  bmcr_clock_gate u_work_gate (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(taken != '0),
      .clk_o   (work_clk)
  );

  always_ff @(posedge work_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      work <= '0;
    end else begin
      work <= shadow_i[pick];
    end
  end

  // active configuration, each stream written through its own clock gate on an accept; a
  // refused stream stops and gives up its partition, so the restart goes out either way
  logic [NumStreams-1:0] copy;

  assign copy = (state_q == SeqDecide && accept) ? NumStreams'(1) << current_q : '0;

  for (genvar s = 0; s < NumStreams; s++) begin : g_active
    logic active_clk;
    bmcr_stream_ctl_t active_q;
    logic [EndW-1:0] active_end_q;

    bmcr_clock_gate u_gate (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .enable_i(copy[s]),
        .clk_o   (active_clk)
    );

    always_ff @(posedge active_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q <= '0;
        active_end_q <= '0;
      end else begin
        active_q <= work;
        active_end_q <= EndW'(span_end_q);
      end
    end

    assign enabled[s] = active_q.enable && !stopped_q[s];
    assign active_end[s] = active_end_q;

    always_comb begin
      active[s] = active_q;
      active[s].enable = enabled[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= '0;
      refuse_q  <= '0;
      stopped_q <= '0;
      for (int s = 0; s < NumStreams; s++) begin
        refusal_q[s] <= RefuseNone;
      end
    end else begin
      restart_q <= '0;
      refuse_q  <= '0;
      if (state_q == SeqDecide) begin
        restart_q[current_q] <= 1'b1;
        refusal_q[current_q] <= refusal;
        refuse_q[current_q]  <= !accept;
        stopped_q[current_q] <= !accept;
      end
    end
  end

  assign active_o = active;
  assign restart_o = restart_q;
  assign refuse_o = refuse_q;
  assign busy_o = (state_q != SeqIdle) || (pending_q != '0) || (restart_q != '0);
  assign sweep_busy_o = fresh_q != '0;

  for (genvar s = 0; s < NumStreams; s++) begin : g_refusal
    assign refusal_o[s] = refusal_q[s];
  end

`ifndef SYNTHESIS
  // verilog_format: off
  a_one_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(restart_q));

  a_refusal_restarts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (refuse_q & ~restart_q) == '0);

  a_refused_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (refuse_q & enabled) == '0);

  a_check_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == SeqSpan || state_q == SeqOverlap |-> step_q <= TopBit);

  a_current_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q != SeqIdle |=> $stable(current_q));

  a_work_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q != SeqIdle |=> $stable(work));

  a_accepted_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restart_q != '0 && (restart_q & refuse_q) == '0 && enabled[current_q] |->
      SpanW'(active_end[current_q]) <= BufWords);

  // no two enabled partitions share a word, except one still waiting for its enable commit check
  for (genvar i = 0; i < NumStreams; i++) begin : g_apart_first
    for (genvar j = i + 1; j < NumStreams; j++) begin : g_apart_second
      a_partitions_apart :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          enabled[i] && enabled[j] && !fresh_q[i] && !fresh_q[j] |->
          active_end[i] <= active[j].base || active_end[j] <= active[i].base);
    end
  end
  // verilog_format: on
`endif

endmodule
