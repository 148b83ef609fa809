module bmcr_resampler
  import bmcr_pkg::*;
#(
    parameter bmcr_cfg_t Cfg = BmcrDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic      job_valid_i,
    input  bmcr_job_t job_i,
    output logic      job_ready_o,

    output logic             result_valid_o,
    output bmcr_job_result_t result_o,

    output logic                tap_rd_valid_o,
    output logic [BufAddrW-1:0] tap_rd_addr_o,
    input  logic                tap_rd_ready_i,
    input  logic [ SampleW-1:0] jb_rdata_i,

    input  logic                       prod_valid_i,
    input  bmcr_prod_req_t             prod_i,
    output logic                       prod_ready_o,
    output logic                       prod_rsp_valid_o,
    output logic signed    [ProdW-1:0] prod_rsp_o,

    input  logic                           coef_req_valid_i,
    input  bmcr_coef_req_t                 coef_req_i,
    output logic                           coef_req_ready_o,
    output logic                           coef_rsp_valid_o,
    output logic           [CoefWordW-1:0] coef_rsp_rdata_o
);

  localparam int unsigned LastTap = Cfg.taps - 1;
  localparam int unsigned MirrorBit = $clog2(Cfg.taps) - 1;
  localparam int unsigned ScaleW = DeltaW + WeightW + 1;
  localparam int unsigned OutShift = IcoefW - 1;
  localparam int unsigned ScaledW = AccW - OutShift + 1;
  localparam logic [WeightW-1:0] WeightOne = WeightW'(1) << InterpW;
  localparam logic signed [SampleW-1:0] SampleMax = {1'b0, {(SampleW - 1) {1'b1}}};
  localparam logic signed [SampleW-1:0] SampleMin = {1'b1, {(SampleW - 1) {1'b0}}};

  // issue state
  logic                            running_q;
  logic                            busy_q;
  logic            [     TapW-1:0] tap_q;
  logic            [    SlotW-1:0] slot_q;
  logic            [ BufAddrW-1:0] addr_q;
  logic            [     TapW-1:0] first_tap_q;
  logic            [     TapW-1:0] end_tap_q;
  logic            [    SlotW-1:0] depth_q;
  logic            [   PhaseW-1:0] phase_q;
  logic            [  InterpW-1:0] weight_q;
  logic            [  WeightW-1:0] weight_mirror_q;
  bmcr_entry_tag_t                 job_tag_q;

  logic                            tap_in_range;
  logic                            last_tap;
  logic                            tap_fire;
  logic                            job_fire;
  logic            [    SlotW-1:0] slot_next;
  logic                            slot_wrap;
  logic            [   PhaseW-1:0] job_phase;
  logic            [  InterpW-1:0] job_weight;

  // coefficient memory
  logic                            coef_access;
  logic                            coef_ram_req;
  logic                            coef_ram_we;
  logic            [CoefAddrW-1:0] coef_ram_addr;
  logic            [CoefAddrW-1:0] coef_tap_addr;
  logic            [CoefWordW-1:0] coef_ram_rdata;

  // fetch stage
  logic                            fetch_live_q;
  logic                            fetch_last_q;
  logic            [  WeightW-1:0] fetch_weight_q;
  bmcr_entry_tag_t                 fetch_tag_q;

  // operand stage
  logic                            operand_live_q;
  logic                            operand_last_q;
  bmcr_entry_tag_t                 operand_tag_q;
  logic signed     [    CoefW-1:0] operand_coef_q;
  logic signed     [   DeltaW-1:0] operand_delta_q;
  logic signed     [    WeightW:0] operand_weight_q;
  logic signed     [  SampleW-1:0] operand_sample_q;

  // scale stage
  logic                            scale_live_q;
  logic                            scale_last_q;
  bmcr_entry_tag_t                 scale_tag_q;
  logic signed     [   ScaleW-1:0] scale_product;
  logic signed     [   ScaleW-1:0] scale_q;
  logic signed     [    CoefW-1:0] scale_coef_q;
  logic signed     [  SampleW-1:0] scale_sample_q;
  logic signed     [    CoefW-1:0] scale_high;
  logic signed     [    CoefW-1:0] blend;
  logic signed     [   IcoefW-1:0] interp_coef;

  // multiply stage
  logic                            prod_fire;
  logic                            mul_live_q;
  logic                            mul_job_q;
  logic                            mul_last_q;
  bmcr_entry_tag_t                 mul_tag_q;
  logic signed     [  SampleW-1:0] mul_sample_q;
  logic signed     [   IcoefW-1:0] mul_coef_q;

  // product stage
  logic                            product_live_q;
  logic                            product_job_q;
  logic                            product_last_q;
  bmcr_entry_tag_t                 product_tag_q;
  logic signed     [    ProdW-1:0] product_q;

  // accumulate and round
  logic signed     [     AccW-1:0] acc_q;
  logic signed     [     AccW-1:0] acc_addend;
  logic signed     [     AccW-1:0] acc_sum;
  logic                            sum_valid_q;
  logic signed     [  ScaledW-1:0] sum_q;
  bmcr_entry_tag_t                 sum_tag_q;
  logic signed     [  ScaledW-1:0] scaled;
  logic                            scaled_fits;
  logic signed     [  SampleW-1:0] saturated;

  // issue
  assign job_phase = job_i.frac[PosFracW-1-:PhaseW];
  assign job_weight = job_i.frac[PosFracW-PhaseW-1-:InterpW];

  assign tap_in_range = (tap_q >= first_tap_q) && (tap_q < end_tap_q);
  assign last_tap = tap_q == TapW'(LastTap);
  assign tap_rd_valid_o = busy_q && tap_in_range;
  assign tap_rd_addr_o = addr_q;
  assign tap_fire = busy_q && (!tap_in_range || tap_rd_ready_i);

  // a waiting coefficient access takes the first free cycle after the job
  assign coef_req_ready_o = running_q && !busy_q;

  // the next job is taken in the cycle that issues the last tap, so it needs
  // no holding register
  assign job_ready_o = running_q && !coef_req_valid_i && (!busy_q || (last_tap && tap_fire));
  assign job_fire = job_valid_i && job_ready_o;

  assign slot_next = slot_q + SlotW'(1);
  assign slot_wrap = slot_next >= depth_q;

  // no transfer is accepted before the first edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      tap_q  <= '0;
    end else if (job_fire) begin
      busy_q <= 1'b1;
      tap_q  <= '0;
    end else if (tap_fire) begin
      busy_q <= !last_tap;
      tap_q  <= last_tap ? '0 : tap_q + TapW'(1);
    end
  end

  // job fields and ring walk
  always_ff @(posedge clk_i) begin
    if (job_fire) begin
      first_tap_q     <= job_i.first_tap;
      end_tap_q       <= job_i.end_tap;
      depth_q         <= job_i.depth;
      phase_q         <= job_phase;
      weight_q        <= job_weight;
      weight_mirror_q <= WeightOne - WeightW'(job_weight);
      job_tag_q       <= job_i.tag;
      slot_q          <= job_i.start_slot;
      addr_q          <= job_i.ring_base + BufAddrW'(job_i.start_slot);
    end else if (tap_fire) begin
      if (slot_wrap) begin
        slot_q <= slot_next - depth_q;
        addr_q <= addr_q + BufAddrW'(1) - BufAddrW'(depth_q);
      end else begin
        slot_q <= slot_next;
        addr_q <= addr_q + BufAddrW'(1);
      end
    end
  end

  // coefficient address, mirrored for the first half of the taps
  assign coef_tap_addr = tap_q[MirrorBit] ? {~tap_q[MirrorBit-1:0], phase_q}
                                          : {tap_q[MirrorBit-1:0], ~phase_q};

  assign coef_access = coef_req_valid_i && coef_req_ready_o;
  assign coef_ram_req = tap_rd_valid_o || coef_access;
  assign coef_ram_we = coef_access && coef_req_i.write;
  assign coef_ram_addr = busy_q ? coef_tap_addr : coef_req_i.addr;

  bmcr_sp_ram #(
      .Words(Cfg.coef_words),
      .Width(CoefWordW)
  ) u_coef_ram (
      .clk_i  (clk_i),
      .req_i  (coef_ram_req),
      .we_i   (coef_ram_we),
      .addr_i (coef_ram_addr),
      .wdata_i(coef_req_i.wdata),
      .rdata_o(coef_ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_rsp_valid_o <= 1'b0;
    end else begin
      coef_rsp_valid_o <= coef_access && !coef_req_i.write;
    end
  end

  assign coef_rsp_rdata_o = coef_ram_rdata;

  // pipeline flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_live_q   <= 1'b0;
      fetch_last_q   <= 1'b0;
      operand_live_q <= 1'b0;
      operand_last_q <= 1'b0;
      scale_live_q   <= 1'b0;
      scale_last_q   <= 1'b0;
      mul_live_q     <= 1'b0;
      mul_job_q      <= 1'b0;
      mul_last_q     <= 1'b0;
      product_live_q <= 1'b0;
      product_job_q  <= 1'b0;
      product_last_q <= 1'b0;
    end else begin
      fetch_live_q   <= tap_fire && tap_in_range;
      fetch_last_q   <= tap_fire && last_tap;
      operand_live_q <= fetch_live_q;
      operand_last_q <= fetch_last_q;
      scale_live_q   <= operand_live_q;
      scale_last_q   <= operand_last_q;
      mul_live_q     <= scale_live_q;
      mul_job_q      <= prod_fire;
      mul_last_q     <= scale_last_q;
      product_live_q <= mul_live_q;
      product_job_q  <= mul_job_q;
      product_last_q <= mul_last_q;
    end
  end

  // the stages load every cycle and the live flags mark what counts, only the
  // multiplier operands keep still between taps so the multipliers do not
  // toggle, and the product register keeps its enable because synthesis builds
  // a faster multiplier behind it

  // fetch
  always_ff @(posedge clk_i) begin
    fetch_weight_q <= tap_q[MirrorBit] ? WeightW'(weight_q) : weight_mirror_q;
    fetch_tag_q    <= job_tag_q;
  end

  // operands of multiplier one
  always_ff @(posedge clk_i) begin
    operand_tag_q    <= fetch_tag_q;
    operand_coef_q   <= coef_ram_rdata[CoefWordW-1-:CoefW];
    operand_sample_q <= jb_rdata_i;
    if (fetch_live_q) begin
      operand_delta_q  <= coef_ram_rdata[DeltaW-1:0];
      operand_weight_q <= {1'b0, fetch_weight_q};
    end
  end

  // multiplier one
  assign scale_product = operand_delta_q * operand_weight_q;

  always_ff @(posedge clk_i) begin
    scale_tag_q    <= operand_tag_q;
    scale_q        <= scale_product;
    scale_coef_q   <= operand_coef_q;
    scale_sample_q <= operand_sample_q;
  end

  // interpolated coefficient
  // ((coef << 16) + scale) >>> 15 needs no adder below bit 16, where coef is zero
  assign scale_high = CoefW'($signed(scale_q[ScaleW-1:InterpW]));
  assign blend = scale_coef_q + scale_high;
  assign interp_coef = {blend, scale_q[InterpW-1]};

  // product jobs take multiplier two when no tap needs it
  assign prod_ready_o = running_q && !scale_live_q;
  assign prod_fire = prod_valid_i && prod_ready_o;

  always_ff @(posedge clk_i) begin
    mul_tag_q <= scale_tag_q;
    if (scale_live_q) begin
      mul_sample_q <= scale_sample_q;
      mul_coef_q   <= interp_coef;
    end else if (prod_fire) begin
      mul_sample_q <= prod_i.a;
      mul_coef_q   <= prod_i.b;
    end
  end

  // multiplier two
  always_ff @(posedge clk_i) begin
    product_tag_q <= mul_tag_q;
    if (mul_live_q || mul_job_q) begin
      product_q <= mul_sample_q * mul_coef_q;
    end
  end

  assign prod_rsp_valid_o = product_job_q;
  assign prod_rsp_o = product_q;

  // accumulate
  assign acc_addend = product_live_q ? AccW'(product_q) : '0;
  assign acc_sum = acc_q + acc_addend;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q       <= '0;
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= product_last_q;
      if (product_last_q) begin
        acc_q <= '0;
      end else if (product_live_q) begin
        acc_q <= acc_sum;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (product_last_q) begin
      sum_q     <= acc_sum[AccW-1-:ScaledW];
      sum_tag_q <= product_tag_q;
    end
  end

  // round and saturate
  assign scaled = ScaledW'($signed(sum_q[ScaledW-1:1])) + ScaledW'(sum_q[0]);
  assign scaled_fits = &scaled[ScaledW-1:SampleW-1] || ~|scaled[ScaledW-1:SampleW-1];
  assign saturated = scaled_fits ? scaled[SampleW-1:0]
                                 : (scaled[ScaledW-1] ? SampleMin : SampleMax);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_o <= 1'b0;
    end else begin
      result_valid_o <= sum_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_valid_q) begin
      result_o.sample <= saturated;
      result_o.tag    <= sum_tag_q;
    end
  end

`ifndef SYNTHESIS
  // the reset only disables the checks below, it drives no logic
  /* verilator lint_off SYNCASYNCNET */
  localparam int unsigned TrackDepth = 4;
  localparam int unsigned TrackW = $clog2(TrackDepth);

  logic            [TrackW-1:0] track_push_q;
  logic            [TrackW-1:0] track_sum_q;
  logic            [TrackW-1:0] track_result_q;
  logic            [  TrackW:0] track_count_q;
  logic            [    TapW:0] track_taps_q   [TrackDepth];
  bmcr_entry_tag_t              track_tag_q    [TrackDepth];
  logic            [    TapW:0] live_count_q;
  logic            [    TapW:0] expected_taps;
  logic            [    TapW:0] taps_high;

  assign taps_high = (job_i.end_tap > TapW'(Cfg.taps)) ? (TapW + 1)'(Cfg.taps)
                                                       : (TapW + 1)'(job_i.end_tap);
  assign expected_taps = (taps_high > (TapW + 1)'(job_i.first_tap))
                         ? taps_high - (TapW + 1)'(job_i.first_tap) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_push_q   <= '0;
      track_sum_q    <= '0;
      track_result_q <= '0;
      track_count_q  <= '0;
      live_count_q   <= '0;
    end else begin
      if (job_fire) begin
        track_taps_q[track_push_q] <= expected_taps;
        track_tag_q[track_push_q]  <= job_i.tag;
        track_push_q               <= track_push_q + 1'b1;
      end
      if (product_last_q) begin
        track_sum_q  <= track_sum_q + 1'b1;
        live_count_q <= '0;
      end else if (product_live_q) begin
        live_count_q <= live_count_q + 1'b1;
      end
      if (result_valid_o) begin
        track_result_q <= track_result_q + 1'b1;
      end
      track_count_q <= track_count_q + (TrackW + 1)'(job_fire) - (TrackW + 1)'(result_valid_o);
    end
  end

  // a request waits unchanged for its ready
  property p_hold(valid, ready, data);
    @(posedge clk_i) disable iff (!rst_ni) (valid && !ready) |=> (valid && $stable(
        data
    ));
  endproperty

  // job handshake
  a_job_hold :
  assert property (p_hold(job_valid_i, job_ready_o, job_i));
  a_job_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_fire |-> !busy_q || (tap_fire && last_tap));
  a_job_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_fire |=> busy_q && tap_q == '0);
  a_start_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_fire |-> job_i.start_slot < job_i.depth);

  // tap reads
  a_tap_retry :
  assert property (p_hold(tap_rd_valid_o, tap_rd_ready_i, tap_rd_addr_o));

  // result order
  a_jobs_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) track_count_q <= (TrackW + 1)'(3));
  a_result_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_o |-> track_count_q != '0);
  a_result_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_o |-> result_o.tag == track_tag_q[track_result_q]);

  // accumulator taps per job
  a_tap_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      product_last_q |->
      live_count_q + (TapW + 1)'(product_live_q) == track_taps_q[track_sum_q]);

  // coefficient access only between jobs
  a_coef_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) coef_access |-> !busy_q);
  a_coef_no_tap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) coef_access |-> !tap_rd_valid_o);
  a_coef_blocks_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) coef_req_valid_i |-> !job_fire);
  a_coef_hold :
  assert property (p_hold(coef_req_valid_i, coef_req_ready_o, coef_req_i));

  // product jobs
  a_prod_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prod_fire |-> ##2 prod_rsp_valid_o);
  a_prod_shares :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(mul_live_q && mul_job_q));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
