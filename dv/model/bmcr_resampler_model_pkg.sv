`timescale 1ns / 1ps

package bmcr_resampler_model_pkg;

  import bmcr_pkg::*;

  localparam int unsigned TableWords = 4096;
  localparam int unsigned NumTaps = 64;
  localparam int unsigned NumPhases = 128;
  localparam int unsigned MirrorPoint = 2 * TableWords;
  localparam int unsigned WeightOne = 1 << InterpW;
  localparam int unsigned CoefShift = 15;
  localparam int unsigned OutShift = 22;

  typedef logic signed [SampleW-1:0] sample_t;
  typedef logic signed [IcoefW-1:0] icoef_t;
  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic [CoefWordW-1:0] coef_word_t;

  coef_word_t table_words[TableWords];

  // table access: set_word, get_word, load_table
  function automatic void set_word(int unsigned addr, coef_word_t word);
    table_words[addr%TableWords] = word;
  endfunction

  function automatic coef_word_t get_word(int unsigned addr);
    return table_words[addr%TableWords];
  endfunction

  function automatic logic signed [CoefW-1:0] word_coef(coef_word_t word);
    return word[CoefWordW-1-:CoefW];
  endfunction

  function automatic logic signed [DeltaW-1:0] word_delta(coef_word_t word);
    return word[DeltaW-1:0];
  endfunction

  // the file must fill every word, so a short or missing file stops the run
  function void load_table(string path);
    coef_word_t staged[TableWords];
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "coefficient table %s cannot be opened", path);
    $fclose(fd);
    foreach (staged[a]) staged[a] = 'x;
    $readmemh(path, staged);
    foreach (staged[a]) begin
      if ($isunknown(staged[a])) $fatal(1, "coefficient table %s has no valid word %0d", path, a);
      table_words[a] = staged[a];
    end
  endfunction

  // point and weight of tap k
  function automatic void tap_point(input int tap, input logic [PosFracW-1:0] frac,
                                    output int unsigned addr, output int unsigned weight);
    int unsigned phase;
    int unsigned phi;
    int unsigned point;
    phase = 32'(frac[PosFracW-1-:PhaseW]);
    phi   = 32'(frac[PosFracW-PhaseW-1-:InterpW]);
    point = NumPhases * (NumTaps - 1 - tap) + phase;
    if (point < TableWords) begin
      addr   = point;
      weight = phi;
    end else begin
      addr   = MirrorPoint - 1 - point;
      weight = WeightOne - phi;
    end
  endfunction

  // interpolated coefficient c_k, LSB 2^-22
  function automatic icoef_t interp_coef(int tap, logic [PosFracW-1:0] frac);
    int unsigned addr;
    int unsigned weight;
    coef_word_t word;
    longint sum;
    longint shifted;
    tap_point(tap, frac, addr, weight);
    word = table_words[addr];
    sum = (longint'(word_coef(word)) <<< InterpW) + longint'(word_delta(word)) * longint'(weight);
    shifted = sum >>> CoefShift;
    return shifted[IcoefW-1:0];
  endfunction

  // product job
  function automatic prod_t product(logic signed [ProdAW-1:0] a, logic signed [ProdBW-1:0] b);
    longint full;
    full = longint'(a) * longint'(b);
    return full[ProdW-1:0];
  endfunction

  // rounding and saturation of the accumulator
  function automatic sample_t round_output(logic signed [AccW-1:0] acc);
    longint rounded;
    rounded = (longint'(acc) + (longint'(1) <<< (OutShift - 1))) >>> OutShift;
    if (rounded > longint'(2 ** (SampleW - 1) - 1)) return {1'b0, {(SampleW - 1) {1'b1}}};
    if (rounded < -longint'(2 ** (SampleW - 1))) return {1'b1, {(SampleW - 1) {1'b0}}};
    return rounded[SampleW-1:0];
  endfunction

  function automatic logic signed [AccW-1:0] accumulate(input sample_t window[NumTaps],
                                                        input int first_tap, input int end_tap,
                                                        input logic [PosFracW-1:0] frac);
    logic signed [AccW-1:0] acc;
    prod_t term;
    acc = '0;
    for (int k = 0; k < NumTaps; k++) begin
      if (k >= first_tap && k < end_tap) begin
        term = product(window[k], interp_coef(k, frac));
        acc  = acc + AccW'(term);
      end
    end
    return acc;
  endfunction

  // output job, window[k] holds input index floor(x) - 31 + k
  function automatic logic signed [SampleW-1:0] resample(
      input logic signed [SampleW-1:0] window[64], input int first_tap, input int end_tap,
      input logic [PosFracW-1:0] frac);
    return round_output(accumulate(window, first_tap, end_tap, frac));
  endfunction

endpackage
