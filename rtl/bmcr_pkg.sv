package bmcr_pkg;

  // sizes
  typedef struct packed {
    int unsigned num_streams;
    int unsigned buf_words;
    int unsigned coef_words;
    int unsigned taps;
    int unsigned phases;
    int unsigned fifo_depth;
    int unsigned ts_depth;
    int unsigned max_slots;
  } bmcr_cfg_t;

  localparam bmcr_cfg_t BmcrDefaultCfg = '{
      num_streams: 4,
      buf_words: 12288,
      coef_words: 4096,
      taps: 64,
      phases: 128,
      fifo_depth: 16,
      ts_depth: 32,
      max_slots: 16
  };

  // widths
  localparam int unsigned NumStreams = 4;
  localparam int unsigned StreamW = 2;
  localparam int unsigned SampleW = 24;
  localparam int unsigned LaneW = 32;
  localparam int unsigned IndexW = 32;
  localparam int unsigned BufAddrW = 14;
  localparam int unsigned SlotW = 14;
  localparam int unsigned ChanW = 5;
  localparam int unsigned TagW = 2;
  localparam int unsigned NsW = 64;
  localparam int unsigned FracW = 16;
  localparam int unsigned LocalTimeW = NsW + FracW;
  localparam int unsigned DueW = 48;
  localparam int unsigned TimeW = DueW + FracW;
  localparam int unsigned TsIndexW = 16;
  localparam int unsigned TsAddrW = 7;
  localparam int unsigned CoefAddrW = 12;
  localparam int unsigned CoefW = 22;
  localparam int unsigned DeltaW = 18;
  localparam int unsigned CoefWordW = CoefW + DeltaW;
  localparam int unsigned WeightW = 17;
  localparam int unsigned IcoefW = 23;
  localparam int unsigned AccW = 48;
  localparam int unsigned PhaseW = 7;
  localparam int unsigned InterpW = 16;
  localparam int unsigned PosFracW = 32;
  localparam int unsigned PosW = IndexW + PosFracW;
  localparam int unsigned OvershootW = PosFracW + 2;
  localparam int unsigned RatioW = 34;
  localparam int unsigned TapW = 7;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned MuteShift = 24;
  localparam int unsigned FreqW = 32;
  localparam int unsigned PeriodW = 32;
  localparam int unsigned ErrorW = 32;
  localparam int unsigned FifoCountW = 5;
  localparam int unsigned ProdAW = SampleW;
  localparam int unsigned ProdBW = IcoefW;
  localparam int unsigned ProdW = ProdAW + ProdBW;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  // constants
  localparam logic [RatioW-1:0] RatioOne = RatioW'(64'h1_0000_0000);
  localparam int unsigned TickNs = 125_000;
  localparam int unsigned HistoryTaps = 31;

  // bus types
  typedef struct packed {
    logic [ApbAddrW-1:0] paddr;
    logic psel;
    logic penable;
    logic pwrite;
    logic [ApbDataW-1:0] pwdata;
    logic [ApbDataW/8-1:0] pstrb;
    logic [2:0] pprot;
  } bmcr_apb_req_t;

  typedef struct packed {
    logic [ApbDataW-1:0] prdata;
    logic pready;
    logic pslverr;
  } bmcr_apb_rsp_t;

  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic [IndexW-1:0] first_index;
    logic [31:0] pres_time;
  } bmcr_axis_user_t;

  typedef struct packed {
    logic tvalid;
    logic [LaneW-1:0] tdata;
    logic tlast;
    bmcr_axis_user_t tuser;
  } bmcr_axis_req_t;

  typedef struct packed {logic tready;} bmcr_axis_rsp_t;

  // register-driven control
  typedef enum logic [1:0] {
    Rate48k  = 2'd0,
    Rate96k  = 2'd1,
    Rate192k = 2'd2
  } bmcr_rate_e;

  typedef struct packed {
    logic enable;
    logic [ChanW-1:0] channels;
    bmcr_rate_e rate;
    logic [BufAddrW-1:0] base;
    logic [SlotW-1:0] depth;
    logic [SlotW-1:0] fill_target;
    logic [7:0] packet_frames;
    logic [31:0] latency_ns;
  } bmcr_stream_ctl_t;

  typedef struct packed {
    logic enable;
    logic [StreamW-1:0] ref_select;
    logic signed [31:0] codec_latency_ns;
  } bmcr_global_ctl_t;

  typedef struct packed {
    logic [ShiftW-1:0] acq_kp_shift;
    logic [ShiftW-1:0] acq_ki_shift;
    logic [ShiftW-1:0] trk_kp_shift;
    logic [ShiftW-1:0] trk_ki_shift;
    logic [ErrorW-1:0] lock_threshold;
    logic [ErrorW-1:0] unlock_threshold;
    logic [7:0] lock_count;
    logic [15:0] holdover_ticks;
    logic [FreqW-1:0] freq_limit;
    logic [ShiftW-1:0] rate_kp_shift;
    logic [ShiftW-1:0] rate_ki_shift;
    logic signed [5:0] fill_kp_shift;
    logic signed [5:0] fill_ki_shift;
    logic [ErrorW-1:0] fill_limit;
  } bmcr_loop_ctl_t;

  typedef enum logic [2:0] {
    StDisabled = 3'd0,
    StWaiting  = 3'd1,
    StAligning = 3'd2,
    StPlaying  = 3'd3,
    StMuted    = 3'd4
  } bmcr_stream_state_e;

  // time: low 48 bits of ns with 16 fraction bits, differences modulo 2^48 ns
  typedef logic [TimeW-1:0] bmcr_time_t;

  // ingress to scheduler, per stream
  typedef struct packed {
    logic active;
    logic [IndexW-1:0] commit_index;
    logic [SlotW-1:0] commit_slot;
    logic [IndexW-1:0] first_valid;
    logic gap_valid;
    logic [IndexW-1:0] gap_start;
    logic [IndexW-1:0] gap_end;
    logic writing;
    logic whole_valid;
    logic [IndexW-1:0] whole_index;
  } bmcr_ingress_pub_t;

  // scheduler to ingress, per stream
  typedef struct packed {
    logic valid;
    logic [IndexW-1:0] tail;
    logic [IndexW-1:0] horizon;
  } bmcr_play_pub_t;

  // timestamp queue entry
  typedef struct packed {
    logic [TsIndexW-1:0] index;
    logic [DueW-1:0] due_ns;
  } bmcr_ts_entry_t;

  // jitter-buffer write request
  typedef struct packed {
    logic [BufAddrW-1:0] addr;
    logic [SampleW-1:0] data;
    logic fill;
  } bmcr_jb_wr_t;

  // codec port FIFO entry
  typedef struct packed {
    logic [SampleW-1:0] sample;
    logic group_start;
    logic [TagW-1:0] tag;
  } bmcr_fifo_entry_t;

  // group report from a codec port, one per word-clock edge
  typedef struct packed {
    logic missed;
    logic [TagW-1:0] tag;
    logic underrun;
  } bmcr_group_report_t;

  // codec port configuration, quasi-static
  typedef struct packed {
    logic enable;
    bmcr_rate_e rate;
    logic [ChanW-1:0] channels;
  } bmcr_port_ctl_t;

  // carried through the resampler with each output
  typedef struct packed {
    logic [StreamW-1:0] port;
    logic group_start;
    logic [TagW-1:0] tag;
    logic [ShiftW-1:0] shift;
  } bmcr_entry_tag_t;

  typedef struct packed {
    logic [BufAddrW-1:0] ring_base;
    logic [SlotW-1:0] depth;
    logic [SlotW-1:0] start_slot;
    logic [TapW-1:0] first_tap;
    logic [TapW-1:0] end_tap;
    logic [PosFracW-1:0] frac;
    bmcr_entry_tag_t tag;
  } bmcr_job_t;

  typedef struct packed {
    logic signed [SampleW-1:0] sample;
    bmcr_entry_tag_t tag;
  } bmcr_job_result_t;

  typedef struct packed {
    logic signed [ProdAW-1:0] a;
    logic signed [ProdBW-1:0] b;
  } bmcr_prod_req_t;

  typedef struct packed {
    logic write;
    logic [CoefAddrW-1:0] addr;
    logic [CoefWordW-1:0] wdata;
  } bmcr_coef_req_t;

  // measurement records for the servo and the rate estimator
  typedef struct packed {
    logic [StreamW-1:0] stream;
    bmcr_time_t departure;
    bmcr_time_t due;
    logic [OvershootW-1:0] overshoot;
    logic signed [31:0] fill;
    logic [PeriodW-1:0] period;
  } bmcr_meas_t;

  // events, per stream
  typedef struct packed {
    logic late;
    logic missing;
    logic discont;
    logic malformed;
    logic overrun;
  } bmcr_ingress_evt_t;

  typedef struct packed {
    logic underrun;
    logic port_underrun;
    logic group_missed;
  } bmcr_sched_evt_t;

  typedef struct packed {
    bmcr_stream_state_e state;
    logic signed [31:0] fill;
    logic [RatioW-1:0]  ratio;
  } bmcr_stream_status_t;

  // helpers
  function automatic int unsigned frames_per_group(bmcr_rate_e rate);
    case (rate)
      Rate96k:  return 2;
      Rate192k: return 4;
      default:  return 1;
    endcase
  endfunction

endpackage
