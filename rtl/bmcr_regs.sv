module bmcr_regs
  import bmcr_pkg::*;
#(
    parameter bmcr_cfg_t Cfg = BmcrDefaultCfg,
    parameter type apb_req_t = bmcr_apb_req_t,
    parameter type apb_rsp_t = bmcr_apb_rsp_t
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  apb_req_t                             apb_req_i,
    output apb_rsp_t                             apb_rsp_o,
    output logic                                 irq_o,
    output bmcr_global_ctl_t                     global_ctl_o,
    output bmcr_stream_ctl_t                     stream_ctl_o       [NumStreams],
    output bmcr_loop_ctl_t                       loop_ctl_o,
    output logic                [NumStreams-1:0] restart_o,
    output logic                                 coef_req_valid_o,
    output bmcr_coef_req_t                       coef_req_o,
    input  logic                                 coef_req_ready_i,
    input  logic                                 coef_rsp_valid_i,
    input  logic                [ CoefWordW-1:0] coef_rsp_rdata_i,
    input  bmcr_ingress_evt_t                    ingress_evt_i      [NumStreams],
    input  bmcr_sched_evt_t                      sched_evt_i        [NumStreams],
    input  bmcr_stream_status_t                  status_i           [NumStreams],
    input  logic                                 step_i,
    input  logic                                 servo_locked_i,
    input  logic                                 servo_holdover_i,
    input  logic                                 servo_lock_change_i,
    input  logic signed         [     FreqW-1:0] servo_freq_i,
    input  logic signed         [    ErrorW-1:0] servo_phase_error_i,
    input  logic                [NumStreams-1:0] rate_locked_i,
    input  logic                [NumStreams-1:0] rate_lock_change_i,
    input  logic signed         [    ErrorW-1:0] rate_phase_error_i [NumStreams]
);

  localparam int unsigned StrobeW = ApbDataW / 8;
  localparam int unsigned CoefHighW = CoefWordW - ApbDataW;
  localparam int unsigned GlobalIrqW = 2;
  localparam logic [ApbDataW-1:0] IdValue = 32'h424D_4352;
  // above this frequency limit the word clock could be driven out of the
  // scheduler's period check, which would stop every reference measurement
  localparam logic [ApbDataW-1:0] FreqLimitMax = 32'h00F0_0000;
  localparam int unsigned WordLsb = 2;
  localparam int unsigned StreamWordW = 4;
  localparam int unsigned StreamWords = 2 ** StreamWordW;
  localparam int unsigned RefusalW = 3;
  localparam int unsigned CountKinds = 3;
  localparam int unsigned KindW = 2;

  // global offsets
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

  // stream page, words that hold a register and words that are read-only
  localparam logic [3:0] StreamPage = 4'h1;
  localparam logic [StreamWords-1:0] StreamMapped = 16'hFF7F;
  localparam logic [StreamWords-1:0] StreamReadOnly = 16'h0F00;

  // field positions
  localparam int unsigned CtrlRefLsb = 4;
  localparam int unsigned CommitRefBit = 4;
  localparam int unsigned StatusLockBit = 1;
  localparam int unsigned StatusHoldoverBit = 2;
  localparam int unsigned StatusBusyBit = 3;
  localparam int unsigned StatusRefLsb = 4;
  localparam int unsigned IrqStreamLsb = 4;
  localparam int unsigned ShiftKiLsb = 8;

  // global interrupt bits
  localparam int unsigned IrqServoLockChange = 0;
  localparam int unsigned IrqTimeStep = 1;

  typedef enum logic [5:0] {
    RegNone,
    RegId,
    RegCtrl,
    RegCommit,
    RegStatus,
    RegIrqStatus,
    RegIrqEnable,
    RegCoefIndex,
    RegCoefDataLo,
    RegCoefDataHi,
    RegServoAcq,
    RegServoTrk,
    RegLockThreshold,
    RegUnlockThreshold,
    RegLockCount,
    RegHoldoverTicks,
    RegFreqLimit,
    RegCodecLatency,
    RegRateShifts,
    RegFillShifts,
    RegFillLimit,
    RegServoFreq,
    RegServoPhaseError,
    RegStream
  } reg_e;

  // loop words: registers, implemented bits and reset values
  localparam int unsigned LoopWords = 11;
  localparam int unsigned WordCodecLatency = 10;
  localparam reg_e LoopTarget[LoopWords] = '{
      RegServoAcq,
      RegServoTrk,
      RegLockThreshold,
      RegUnlockThreshold,
      RegLockCount,
      RegHoldoverTicks,
      RegFreqLimit,
      RegRateShifts,
      RegFillShifts,
      RegFillLimit,
      RegCodecLatency
  };
  localparam logic [ApbDataW-1:0] LoopMask[LoopWords] = '{
      32'h0000_1F1F,
      32'h0000_1F1F,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_00FF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'h0000_1F1F,
      32'h0000_3F3F,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF
  };
  // gains 2 and 5, 4 and 9, 6 and 13, fill 0 and -2; 50 ns, 500 ns, 16, 80 ticks, 1,000 ppm, 10 us
  localparam logic [ApbDataW-1:0] LoopReset[LoopWords] = '{
      32'h0000_0502,
      32'h0000_0904,
      32'h0032_0000,
      32'h01F4_0000,
      32'h0000_0010,
      32'h0000_0050,
      32'h0041_8937,
      32'h0000_0D06,
      32'h0000_3E00,
      32'h2710_0000,
      32'h0000_0000
  };

  typedef enum logic [1:0] {
    CoefIdle,
    CoefRequest,
    CoefResponse,
    CoefDone
  } coef_state_e;

  function automatic reg_e decode(logic [ApbAddrW-1:0] addr);
    reg_e target;
    target = RegNone;
    if (addr[1:0] == 2'b00) begin
      if (addr[ApbAddrW-1:8] == StreamPage) begin
        if (StreamMapped[addr[WordLsb+:StreamWordW]]) begin
          target = RegStream;
        end
      end else begin
        case (addr)
          AddrId: target = RegId;
          AddrCtrl: target = RegCtrl;
          AddrCommit: target = RegCommit;
          AddrStatus: target = RegStatus;
          AddrIrqStatus: target = RegIrqStatus;
          AddrIrqEnable: target = RegIrqEnable;
          AddrCoefIndex: target = RegCoefIndex;
          AddrCoefDataLo: target = RegCoefDataLo;
          AddrCoefDataHi: target = RegCoefDataHi;
          AddrServoAcq: target = RegServoAcq;
          AddrServoTrk: target = RegServoTrk;
          AddrLockThreshold: target = RegLockThreshold;
          AddrUnlockThreshold: target = RegUnlockThreshold;
          AddrLockCount: target = RegLockCount;
          AddrHoldoverTicks: target = RegHoldoverTicks;
          AddrFreqLimit: target = RegFreqLimit;
          AddrCodecLatency: target = RegCodecLatency;
          AddrRateShifts: target = RegRateShifts;
          AddrFillShifts: target = RegFillShifts;
          AddrFillLimit: target = RegFillLimit;
          AddrServoFreq: target = RegServoFreq;
          AddrServoPhaseError: target = RegServoPhaseError;
          default: target = RegNone;
        endcase
      end
    end
    return target;
  endfunction

  function automatic logic read_only(reg_e target, logic [StreamWordW-1:0] word);
    case (target)
      RegId, RegStatus, RegServoFreq, RegServoPhaseError: return 1'b1;
      RegStream: return StreamReadOnly[word];
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [ApbDataW-1:0] merge_lanes(
      logic [ApbDataW-1:0] old_word, logic [ApbDataW-1:0] new_word, logic [StrobeW-1:0] strobe);
    logic [ApbDataW-1:0] merged;
    for (int b = 0; b < StrobeW; b++) begin
      merged[8*b+:8] = strobe[b] ? new_word[8*b+:8] : old_word[8*b+:8];
    end
    return merged;
  endfunction

  // register state
  logic enable_q;
  logic [StreamW-1:0] ref_shadow_q;
  logic [StreamW-1:0] ref_active_q;
  logic [GlobalIrqW-1:0] irq_enable_q;
  logic time_step_q;
  logic lock_change_q;
  logic [CoefAddrW-1:0] coef_index_q;
  logic [CoefWordW-1:0] coef_hold_q;
  logic [ApbDataW-1:0] loop_words[LoopWords];
  logic [ApbDataW-1:0] freq_limit;
  bmcr_loop_ctl_t loop;
  bmcr_stream_ctl_t shadow[NumStreams];
  bmcr_stream_ctl_t active[NumStreams];
  logic irq_q;

  // commit sequencer
  logic [NumStreams-1:0] commit;
  logic sweep;
  logic [NumStreams-1:0] restart;
  logic [NumStreams-1:0] refuse;
  logic [RefusalW-1:0] refusal[NumStreams];
  logic commit_busy;
  logic sweep_busy;

  bmcr_regs_commit #(
      .Cfg(Cfg)
  ) u_commit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .shadow_i    (shadow),
      .commit_i    (commit),
      .sweep_i     (sweep),
      .active_o    (active),
      .restart_o   (restart),
      .refuse_o    (refuse),
      .refusal_o   (refusal),
      .busy_o      (commit_busy),
      .sweep_busy_o(sweep_busy)
  );

  // status and interrupt terms
  logic global_enable;
  logic [GlobalIrqW-1:0] global_irq;
  logic [NumStreams-1:0] stream_irq;
  logic [ApbDataW-1:0] stream_rdata[NumStreams];
  logic [ApbDataW-1:0] count_rdata;

  assign global_enable = enable_q && !sweep_busy;
  assign global_irq[IrqServoLockChange] = lock_change_q;
  assign global_irq[IrqTimeStep] = time_step_q;

  // decode in the setup phase
  reg_e read_target;
  logic [StreamW-1:0] read_stream;
  logic [StreamWordW-1:0] read_word;
  logic read_error;

  assign read_target = decode(apb_req_i.paddr);
  assign read_stream = apb_req_i.paddr[7:6];
  assign read_word = apb_req_i.paddr[WordLsb+:StreamWordW];
  assign read_error = (read_target == RegNone) || (apb_req_i.pwrite && read_only(
      read_target, read_word
  ));

  // transfer tracking
  logic held_q;
  reg_e target_q;
  logic [StreamW-1:0] stream_q;
  logic [StreamWordW-1:0] word_q;
  logic write_q;
  logic error_q;
  logic coef_q;
  logic count_read_q;
  logic count_clear_q;
  coef_state_e coef_state_q;
  logic capture;
  logic coef_access;
  logic coef_start;
  logic pready;
  logic done;
  logic write;
  logic gated_write;
  logic coef_accept;
  logic coef_return;
  logic [CoefHighW-1:0] coef_high;

  // counter words are decoded from the address at capture, to keep the decode
  // off the path through the counters' incrementer
  logic count_word;

  assign count_word = read_word[StreamWordW-1:KindW] == '1 && read_word[KindW-1:0] != '1;
  assign capture = apb_req_i.psel && !held_q;
  assign coef_access = (apb_req_i.paddr == AddrCoefDataHi && apb_req_i.pwrite) ||
      (apb_req_i.paddr == AddrCoefDataLo && !apb_req_i.pwrite);
  assign pready = apb_req_i.psel && apb_req_i.penable && held_q &&
      (!coef_q || coef_state_q == CoefDone);
  assign done = pready;
  assign write = done && write_q && !error_q;
  // the clock gates of the register words and counters take their enables on the falling edge, so
  // they see a register write from the captured flops alone: an APB master is in its access phase
  // whenever a captured register transfer is held
  assign gated_write = held_q && write_q && !error_q && !coef_q;
  assign coef_start = (coef_state_q == CoefIdle) && held_q && coef_q;
  assign coef_accept = (coef_state_q == CoefRequest) && coef_req_ready_i;
  assign coef_return = coef_rsp_valid_i && (coef_state_q == CoefResponse ||
                                            (coef_accept && !write_q));
  assign coef_high = apb_req_i.pstrb[0] ? apb_req_i.pwdata[CoefHighW-1:0] :
      coef_hold_q[CoefWordW-1:ApbDataW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      target_q <= RegNone;
      stream_q <= '0;
      word_q <= '0;
      write_q <= 1'b0;
      error_q <= 1'b0;
      coef_q <= 1'b0;
      count_read_q <= 1'b0;
      count_clear_q <= 1'b0;
    end else begin
      if (capture) begin
        held_q <= 1'b1;
        target_q <= read_target;
        stream_q <= read_stream;
        word_q <= apb_req_i.paddr[WordLsb+:StreamWordW];
        write_q <= apb_req_i.pwrite;
        error_q <= read_error;
        coef_q <= coef_access;
        count_read_q <= read_target == RegStream && !apb_req_i.pwrite && count_word;
        count_clear_q <= read_target == RegStream && apb_req_i.pwrite && !read_error &&
            !coef_access && count_word;
      end else if (done || !apb_req_i.psel) begin
        held_q <= 1'b0;
      end
    end
  end

  // read path, selected in the access phase from the captured address
  logic count_read;
  logic [ApbDataW-1:0] read_data;

  assign count_read = count_read_q;

  always_comb begin
    unique case (target_q)
      RegId: read_data = IdValue;
      RegCtrl: read_data = ApbDataW'(enable_q) | (ApbDataW'(ref_shadow_q) << CtrlRefLsb);
      RegStatus: begin
        read_data = ApbDataW'(global_enable) | (ApbDataW'(servo_locked_i) << StatusLockBit) |
            (ApbDataW'(servo_holdover_i) << StatusHoldoverBit) |
            (ApbDataW'(commit_busy) << StatusBusyBit) | (ApbDataW'(ref_active_q) << StatusRefLsb);
      end
      RegIrqStatus: read_data = ApbDataW'(global_irq) | (ApbDataW'(stream_irq) << IrqStreamLsb);
      RegIrqEnable: read_data = ApbDataW'(irq_enable_q);
      RegCoefIndex: read_data = ApbDataW'(coef_index_q);
      RegCoefDataLo: read_data = coef_hold_q[ApbDataW-1:0];
      RegCoefDataHi: read_data = ApbDataW'(coef_hold_q[CoefWordW-1:ApbDataW]);
      RegServoAcq: read_data = loop_words[0];
      RegServoTrk: read_data = loop_words[1];
      RegLockThreshold: read_data = loop_words[2];
      RegUnlockThreshold: read_data = loop_words[3];
      RegLockCount: read_data = loop_words[4];
      RegHoldoverTicks: read_data = loop_words[5];
      RegFreqLimit: read_data = freq_limit;
      RegCodecLatency: read_data = loop_words[WordCodecLatency];
      RegRateShifts: read_data = loop_words[7];
      RegFillShifts: read_data = loop_words[8];
      RegFillLimit: read_data = loop_words[9];
      RegServoFreq: read_data = servo_freq_i;
      RegServoPhaseError: read_data = servo_phase_error_i;
      RegStream: read_data = count_read ? count_rdata : stream_rdata[stream_q];
      default: read_data = '0;
    endcase
  end

  // coefficient table access, started in the cycle after the setup phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_state_q <= CoefIdle;
    end else begin
      unique case (coef_state_q)
        CoefIdle: begin
          if (coef_start) begin
            coef_state_q <= CoefRequest;
          end
        end
        CoefRequest: begin
          if (coef_accept) begin
            if (write_q || coef_return) begin
              coef_state_q <= CoefDone;
            end else begin
              coef_state_q <= CoefResponse;
            end
          end
        end
        CoefResponse: begin
          if (coef_return) begin
            coef_state_q <= CoefDone;
          end
        end
        CoefDone: begin
          if (done || !apb_req_i.psel) begin
            coef_state_q <= CoefIdle;
          end
        end
        default: begin
          coef_state_q <= CoefIdle;
        end
      endcase
    end
  end

  assign coef_req_valid_o = coef_state_q == CoefRequest;
  assign coef_req_o.write = write_q;
  assign coef_req_o.addr  = coef_index_q;
  // the holding register takes the high byte as the write starts and stays put until it ends
  assign coef_req_o.wdata = coef_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_index_q <= '0;
    end else if (write && target_q == RegCoefIndex) begin
      coef_index_q <=
          CoefAddrW'(merge_lanes(ApbDataW'(coef_index_q), apb_req_i.pwdata, apb_req_i.pstrb));
    end else if (done && !error_q && target_q == RegCoefDataHi) begin
      coef_index_q <= coef_index_q + 1'b1;
    end
  end

  // holding register, the high byte is taken when a high write starts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_hold_q <= '0;
    end else begin
      if (coef_start && write_q) begin
        coef_hold_q[CoefWordW-1:ApbDataW] <= coef_high;
      end else if (coef_return) begin
        coef_hold_q[CoefWordW-1:ApbDataW] <= coef_rsp_rdata_i[CoefWordW-1:ApbDataW];
      end
      if (coef_return) begin
        coef_hold_q[ApbDataW-1:0] <= coef_rsp_rdata_i[ApbDataW-1:0];
      end else if (write && target_q == RegCoefDataLo) begin
        coef_hold_q[ApbDataW-1:0] <=
            merge_lanes(coef_hold_q[ApbDataW-1:0], apb_req_i.pwdata, apb_req_i.pstrb);
      end
    end
  end

  // global control
  logic enable_next;
  logic [StreamW-1:0] ref_next;
  logic enable_rise;

  assign enable_next = apb_req_i.pstrb[0] ? apb_req_i.pwdata[0] : enable_q;
  assign ref_next = apb_req_i.pstrb[0] ? apb_req_i.pwdata[CtrlRefLsb+:StreamW] : ref_shadow_q;
  assign enable_rise = write && target_q == RegCtrl && !enable_q && enable_next;
  assign sweep = enable_rise;

  always_comb begin
    commit = '0;
    if (enable_rise) begin
      commit = '1;
    end else if (write && target_q == RegCommit && enable_q && apb_req_i.pstrb[0]) begin
      commit = apb_req_i.pwdata[NumStreams-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      ref_shadow_q <= '0;
      ref_active_q <= '0;
      irq_enable_q <= '0;
      time_step_q <= 1'b0;
      lock_change_q <= 1'b0;
    end else begin
      if (write && target_q == RegCtrl) begin
        enable_q <= enable_next;
        ref_shadow_q <= ref_next;
      end
      if (enable_rise) begin
        ref_active_q <= ref_next;
      end else if (write && target_q == RegCommit && enable_q && apb_req_i.pstrb[0] &&
                   apb_req_i.pwdata[CommitRefBit]) begin
        ref_active_q <= ref_shadow_q;
      end
      if (write && target_q == RegIrqEnable) begin
        irq_enable_q <=
            GlobalIrqW'(merge_lanes(ApbDataW'(irq_enable_q), apb_req_i.pwdata, apb_req_i.pstrb));
      end
      if (step_i) begin
        time_step_q <= 1'b1;
      end else if (write && target_q == RegIrqStatus && apb_req_i.pstrb[0] &&
                   apb_req_i.pwdata[IrqTimeStep]) begin
        time_step_q <= 1'b0;
      end
      if (servo_lock_change_i) begin
        lock_change_q <= 1'b1;
      end else if (write && target_q == RegIrqStatus && apb_req_i.pstrb[0] &&
                   apb_req_i.pwdata[IrqServoLockChange]) begin
        lock_change_q <= 1'b0;
      end
    end
  end

  // loop control and codec latency
  for (genvar w = 0; w < LoopWords; w++) begin : g_loop
    bmcr_regs_word #(
        .Mask (LoopMask[w]),
        .Reset(LoopReset[w])
    ) u_word (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .write_i (gated_write && target_q == LoopTarget[w]),
        .strobe_i(apb_req_i.pstrb),
        .wdata_i (apb_req_i.pwdata),
        .value_o (loop_words[w])
    );
  end

  assign freq_limit = loop_words[6] > FreqLimitMax ? FreqLimitMax : loop_words[6];

  assign loop.acq_kp_shift = loop_words[0][ShiftW-1:0];
  assign loop.acq_ki_shift = loop_words[0][ShiftKiLsb+:ShiftW];
  assign loop.trk_kp_shift = loop_words[1][ShiftW-1:0];
  assign loop.trk_ki_shift = loop_words[1][ShiftKiLsb+:ShiftW];
  assign loop.lock_threshold = loop_words[2];
  assign loop.unlock_threshold = loop_words[3];
  assign loop.lock_count = loop_words[4][7:0];
  assign loop.holdover_ticks = loop_words[5][15:0];
  assign loop.freq_limit = freq_limit;
  assign loop.rate_kp_shift = loop_words[7][ShiftW-1:0];
  assign loop.rate_ki_shift = loop_words[7][ShiftKiLsb+:ShiftW];
  assign loop.fill_kp_shift = loop_words[8][ShiftW:0];
  assign loop.fill_ki_shift = loop_words[8][ShiftKiLsb+:ShiftW+1];
  assign loop.fill_limit = loop_words[9];

  // stream pages
  logic stream_write;

  assign stream_write = gated_write && target_q == RegStream;

  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    bmcr_regs_stream #(
        .WordW(StreamWordW)
    ) u_stream (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .write_i      (stream_write && stream_q == StreamW'(s)),
        .word_i       (word_q),
        .wdata_i      (apb_req_i.pwdata),
        .strobe_i     (apb_req_i.pstrb),
        .read_word_i  (word_q),
        .ingress_evt_i(ingress_evt_i[s]),
        .sched_evt_i  (sched_evt_i[s]),
        .refuse_i     (refuse[s]),
        .refusal_i    (refusal[s]),
        .status_i     (status_i[s]),
        .locked_i     (rate_locked_i[s]),
        .lock_change_i(rate_lock_change_i[s]),
        .phase_error_i(rate_phase_error_i[s]),
        .shadow_o     (shadow[s]),
        .irq_o        (stream_irq[s]),
        .rdata_o      (stream_rdata[s])
    );
  end

  // late, missing and discontinuity counters, a write of any value clears one
  logic [NumStreams*CountKinds-1:0] count_event;

  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      count_event[s*CountKinds+0] = ingress_evt_i[s].late;
      count_event[s*CountKinds+1] = ingress_evt_i[s].missing;
      count_event[s*CountKinds+2] = ingress_evt_i[s].discont;
    end
  end

  bmcr_regs_counter #(
      .Width(ApbDataW),
      .Kinds(CountKinds)
  ) u_counters (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .event_i       (count_event),
      .clear_i       (held_q && count_clear_q),
      .clear_stream_i(stream_q),
      .clear_kind_i  (word_q[KindW-1:0]),
      .read_i        (held_q && count_read),
      .read_stream_i (stream_q),
      .read_kind_i   (word_q[KindW-1:0]),
      .read_data_o   (count_rdata)
  );

  logic unused_pprot;

  assign unused_pprot = ^apb_req_i.pprot;

  // interrupt
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= (stream_irq != '0) || ((global_irq & irq_enable_q) != '0);
    end
  end

  // outputs
  assign apb_rsp_o.prdata = (write_q || error_q) ? '0 : read_data;
  assign apb_rsp_o.pready = pready;
  assign apb_rsp_o.pslverr = pready && error_q;
  assign irq_o = irq_q;

  assign global_ctl_o.enable = global_enable;
  assign global_ctl_o.ref_select = ref_active_q;
  assign global_ctl_o.codec_latency_ns = loop_words[WordCodecLatency];
  assign stream_ctl_o = active;
  assign loop_ctl_o = loop;
  assign restart_o = restart;

`ifndef SYNTHESIS
  // verilog_format: off
  // apb protocol
  a_access_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && apb_req_i.penable && !$past(apb_req_i.penable) |->
      $past(apb_req_i.psel));

  a_access_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && apb_req_i.penable && $past(apb_req_i.psel) |->
      $stable(apb_req_i.paddr) && $stable(apb_req_i.pwrite) && $stable(apb_req_i.pwdata) &&
      $stable(apb_req_i.pstrb));

  a_access_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready |=>
      apb_req_i.psel && apb_req_i.penable);

  a_setup_after_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_rsp_o.pready |=> !apb_req_i.penable);

  a_ready_in_access :
  assert property (@(posedge clk_i)
      apb_rsp_o.pready |-> apb_req_i.psel && apb_req_i.penable);

  a_held_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q |-> apb_req_i.psel && apb_req_i.penable);

  a_gated_write_completes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gated_write |-> write);

  a_ready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !apb_rsp_o.pready);

  // commit
  a_one_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(restart_o));

  a_enable_after_checks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      global_ctl_o.enable |-> !sweep_busy);

  // coefficient handshake
  a_coef_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coef_req_valid_o && !coef_req_ready_i |=> coef_req_valid_o && $stable(coef_req_o));

  a_coef_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coef_state_q == CoefRequest || coef_state_q == CoefResponse |->
      held_q && !apb_rsp_o.pready);

  a_coef_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coef_rsp_valid_i |-> coef_state_q == CoefResponse || (coef_accept && !write_q));
  // verilog_format: on
`endif

endmodule
