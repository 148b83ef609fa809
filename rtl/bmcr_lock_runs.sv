module bmcr_lock_runs #(
    parameter int unsigned CountW = 8
) (
    input  logic [CountW-1:0] count_i,
    input  logic              count_bad_i,
    input  logic              locked_i,
    input  logic              good_i,
    input  logic              bad_i,
    input  logic [CountW-1:0] lock_count_i,
    output logic [CountW-1:0] count_o,
    output logic              locked_o
);

  // one count serves both kinds, since a good error clears the bad count and a
  // bad one the good count
  logic [CountW-1:0] good_count;
  logic [CountW-1:0] bad_count;

  assign good_count = count_bad_i ? '0 : count_i;
  assign bad_count  = count_bad_i ? count_i : '0;

  always_comb begin
    count_o = '0;
    if (good_i) begin
      count_o = good_count + CountW'(good_count != '1);
    end else if (bad_i) begin
      count_o = bad_count + CountW'(bad_count != '1);
    end
    locked_o = locked_i;
    if (!locked_i && good_i && count_o >= lock_count_i) begin
      locked_o = 1'b1;
    end else if (locked_i && bad_i && count_o >= lock_count_i) begin
      locked_o = 1'b0;
    end
  end

endmodule
