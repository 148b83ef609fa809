// runs the proof harnesses in the simulator: the same properties, under
// random stimulus that keeps to the proofs' assumptions
module bmcr_formal_tb;
  import bmcr_pkg::*;

  string test_name;
  int unsigned seed;
  int unsigned cycles;
  int unsigned errors;

  // clocks, periods drawn per seed
  logic clk = 1'b0;
  logic slow_clk = 1'b0;
  real clk_half_ns;
  real slow_half_ns;

  initial begin
    #(1.0);
    forever #(clk_half_ns) clk = !clk;
  end

  initial begin
    #(1.37);
    forever #(slow_half_ns) slow_clk = !slow_clk;
  end

  // asynchronous fifo, core side fast and read side slow, then the other way round
  logic       fifo_wrst_release;
  logic       fifo_rrst_release;
  logic       fifo_push;
  logic [1:0] fifo_wdata;
  logic [2:0] fifo_space;
  logic       fifo_pop;
  logic       fifo_rvalid;
  logic [1:0] fifo_rdata;
  int unsigned fifo_pops;

  bmcr_async_fifo_formal u_fifo (
      .wclk_i        (clk),
      .wrst_release_i(fifo_wrst_release),
      .push_i        (fifo_push),
      .wdata_i       (fifo_wdata),
      .space_o       (fifo_space),
      .rclk_i        (slow_clk),
      .rrst_release_i(fifo_rrst_release),
      .pop_i         (fifo_pop),
      .rvalid_o      (fifo_rvalid),
      .rdata_o       (fifo_rdata)
  );

  // toggle synchronizer
  logic toggle_pulse;
  logic toggle_out;
  int unsigned toggle_pulses;

  bmcr_toggle_sync_formal u_toggle (
      .source_clk_i(slow_clk),
      .pulse_i     (toggle_pulse),
      .dest_clk_i  (clk),
      .pulse_o     (toggle_out)
  );

  // jitter-buffer arbiter
  logic                bypass_valid;
  logic [BufAddrW-1:0] bypass_addr;
  logic                bypass_ready;
  logic                wr_valid;
  bmcr_jb_wr_t         wr;
  logic                wr_ready;
  logic                tap_valid;
  logic [BufAddrW-1:0] tap_addr;
  logic                tap_ready;
  logic [ SampleW-1:0] arb_rdata;
  int unsigned         arb_grants;

  bmcr_sched_arb_formal u_arb (
      .clk_i         (clk),
      .bypass_valid_i(bypass_valid),
      .bypass_addr_i (bypass_addr),
      .bypass_ready_o(bypass_ready),
      .wr_valid_i    (wr_valid),
      .wr_i          (wr),
      .wr_ready_o    (wr_ready),
      .tap_valid_i   (tap_valid),
      .tap_addr_i    (tap_addr),
      .tap_ready_o   (tap_ready),
      .rdata_o       (arb_rdata)
  );

  // resampler
  logic                             job_valid;
  bmcr_job_t                        job;
  logic                             job_ready;
  logic                             result_valid;
  bmcr_entry_tag_t                  result_tag;
  logic                             tap_rd_valid;
  logic             [ BufAddrW-1:0] tap_rd_addr;
  logic                             tap_rd_ready;
  logic             [  SampleW-1:0] jb_rdata;
  logic                             prod_valid;
  bmcr_prod_req_t                   prod;
  logic                             prod_ready;
  logic                             prod_rsp_valid;
  logic                             coef_req_valid;
  bmcr_coef_req_t                   coef_req;
  logic                             coef_req_ready;
  logic                             coef_rsp_valid;
  int unsigned                      results;

  bmcr_resampler_formal u_resampler (
      .clk_i           (clk),
      .job_valid_i     (job_valid),
      .job_i           (job),
      .job_ready_o     (job_ready),
      .result_valid_o  (result_valid),
      .result_tag_o    (result_tag),
      .tap_rd_valid_o  (tap_rd_valid),
      .tap_rd_addr_o   (tap_rd_addr),
      .tap_rd_ready_i  (tap_rd_ready),
      .jb_rdata_i      (jb_rdata),
      .prod_valid_i    (prod_valid),
      .prod_i          (prod),
      .prod_ready_o    (prod_ready),
      .prod_rsp_valid_o(prod_rsp_valid),
      .coef_req_valid_i(coef_req_valid),
      .coef_req_i      (coef_req),
      .coef_req_ready_o(coef_req_ready),
      .coef_rsp_valid_o(coef_rsp_valid)
  );

  // Each draw is taken into a variable first, because under Verilator a draw inside a truncated
  // remainder gave start slots beyond the depth, which the job shape assumption then failed.
  function automatic bmcr_job_t random_job();
    bmcr_job_t next;
    int unsigned draw;
    int unsigned depth;
    int unsigned first_tap;
    next = bmcr_job_t'({$urandom(), $urandom(), $urandom()});
    draw = $urandom();
    depth = 64 + draw % 400;
    next.depth = SlotW'(depth);
    draw = $urandom();
    next.start_slot = SlotW'(draw % depth);
    draw = $urandom();
    next.ring_base = BufAddrW'(draw % (12288 - 464));
    draw = $urandom();
    first_tap = draw % 64;
    next.first_tap = TapW'(first_tap);
    draw = $urandom();
    next.end_tap = TapW'(first_tap + 1 + draw % (64 - first_tap));
    return next;
  endfunction

  // handshakes are sampled at the rising edge, stimulus changes on the falling one
  logic fifo_pushed;
  logic wr_taken;
  logic tap_taken;
  logic job_taken;
  logic prod_taken;
  logic coef_taken;

  always @(posedge clk) begin
    fifo_pushed <= fifo_push && fifo_space != '0;
    wr_taken <= wr_valid && wr_ready;
    tap_taken <= tap_valid && tap_ready;
    job_taken <= job_valid && job_ready;
    prod_taken <= prod_valid && prod_ready;
    coef_taken <= coef_req_valid && coef_req_ready;
    if (bypass_ready || wr_ready || tap_ready) arb_grants++;
    if (result_valid) results++;
  end

  // each side of the fifo is now and then reset on its own for a few cycles
  function automatic int unsigned next_hold(int unsigned hold, int unsigned odds);
    if (hold != 0) return hold - 1;
    if (($urandom() % odds) == 0) return 1 + $urandom() % 20;
    return 0;
  endfunction

  task automatic drive_fast();
    int unsigned hold;
    hold = 0;
    forever begin
      @(negedge clk);
      hold = next_hold(hold, 3000);
      fifo_wrst_release <= hold == 0;
      fifo_push <= (fifo_space != '0) && (($urandom() % 3) != 0);
      fifo_wdata <= 2'($urandom());

      bypass_valid <= ($urandom() % 6) == 0;
      bypass_addr <= BufAddrW'($urandom() % 12288);
      if (!wr_valid || wr_taken) begin
        wr_valid <= ($urandom() % 2) == 0;
        wr <= '{addr: BufAddrW'($urandom() % 12288), data: SampleW'($urandom()), fill: ($urandom() % 4) == 0};
      end
      if (!tap_valid || tap_taken) begin
        tap_valid <= ($urandom() % 2) == 0;
        tap_addr <= BufAddrW'($urandom() % 12288);
      end

      if (!job_valid || job_taken) begin
        job_valid <= ($urandom() % 4) != 0;
        job <= random_job();
      end
      tap_rd_ready <= ($urandom() % 3) != 0;
      jb_rdata <= SampleW'($urandom());
      if (!prod_valid || prod_taken) begin
        prod_valid <= ($urandom() % 20) == 0;
        prod <= bmcr_prod_req_t'({$urandom(), $urandom()});
      end
      if (!coef_req_valid || coef_taken) begin
        coef_req_valid <= ($urandom() % 200) == 0;
        coef_req <= bmcr_coef_req_t'({$urandom(), $urandom()});
      end
    end
  endtask

  always @(posedge slow_clk) begin
    if (fifo_pop && fifo_rvalid) fifo_pops++;
  end

  task automatic drive_slow();
    int unsigned quiet;
    int unsigned hold;
    quiet = 0;
    hold = 0;
    forever begin
      @(negedge slow_clk);
      hold = next_hold(hold, 1000);
      fifo_rrst_release <= hold == 0;
      fifo_pop <= fifo_rvalid && (($urandom() % 3) != 0);
      // a pulse only once the last one has had time to cross
      if (toggle_pulse) begin
        toggle_pulse <= 1'b0;
        toggle_pulses++;
        quiet = 0;
      end else begin
        quiet++;
        toggle_pulse <= (quiet > 4 * (2 + int'(clk_half_ns / slow_half_ns))) && (($urandom() % 2) == 0);
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST=<name>");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    clk_half_ns = 1.302;
    slow_half_ns = 1.302 * (2.0 + real'($urandom() % 31) / 3.0);
    if (test_name == "formal_props_swapped") begin
      real swap;
      swap = clk_half_ns;
      clk_half_ns = slow_half_ns;
      slow_half_ns = swap;
    end
    cycles = 40000;
    {fifo_wrst_release, fifo_rrst_release, fifo_push, fifo_wdata, fifo_pop, toggle_pulse} = '0;
    {fifo_pushed, wr_taken, tap_taken, job_taken, prod_taken, coef_taken} = '0;
    {bypass_valid, bypass_addr, wr_valid, wr, tap_valid, tap_addr} = '0;
    {job_valid, job, tap_rd_ready, jb_rdata, prod_valid, prod, coef_req_valid, coef_req} = '0;
    fork
      drive_fast();
      drive_slow();
    join_none
    repeat (cycles) @(posedge clk);
    $display("fifo pops %0d, toggle pulses %0d, arbiter grants %0d, resampler results %0d",
             fifo_pops, toggle_pulses, arb_grants, results);
    if (fifo_pops < 100 || toggle_pulses < 20 || arb_grants < 1000 || results < 50) begin
      $error("too little traffic for the properties to be exercised");
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
