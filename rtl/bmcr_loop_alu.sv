module bmcr_loop_alu #(
    parameter int unsigned WorkW = 34,
    parameter int unsigned HalfW = 32,
    parameter int unsigned ErrorHighW = 32
) (
    input  logic [     WorkW-1:0] operand_x_i,
    input  logic [     WorkW-1:0] operand_y_i,
    input  logic                  subtract_i,
    input  logic                  carry_i,
    output logic [     WorkW-1:0] sum_o,
    output logic                  chain_carry_o,
    input  logic [     WorkW-1:0] compare_i,
    input  logic [     HalfW-1:0] bound_i,
    output logic                  negative_o,
    output logic                  exceeds_o,
    input  logic [ErrorHighW-1:0] error_high_i,
    input  logic [     HalfW-1:0] error_low_i,
    output logic [     HalfW-1:0] error_o
);

  localparam int unsigned LowerW = WorkW / 2;
  localparam int unsigned UpperW = WorkW - LowerW;

  localparam logic [HalfW-1:0] ErrorMax = {1'b0, {(HalfW - 1) {1'b1}}};
  localparam logic [HalfW-1:0] ErrorMin = {1'b1, {(HalfW - 1) {1'b0}}};

  // carry select at the middle: the upper half is summed for both carries, so
  // the ripple through the operand selects fits the cycle
  logic [ WorkW-1:0] addend;
  logic [  LowerW:0] sum_lower;
  logic [UpperW-1:0] sum_upper_zero;
  logic [UpperW-1:0] sum_upper_one;

  assign addend = operand_y_i ^ {WorkW{subtract_i}};
  assign sum_lower = {1'b0, operand_x_i[LowerW-1:0]} + {1'b0, addend[LowerW-1:0]} +
      (LowerW + 1)'(carry_i);
  assign sum_upper_zero = operand_x_i[WorkW-1:LowerW] + addend[WorkW-1:LowerW];
  assign sum_upper_one = operand_x_i[WorkW-1:LowerW] + addend[WorkW-1:LowerW] + 1'b1;
  assign sum_o = {sum_lower[LowerW] ? sum_upper_one : sum_upper_zero, sum_lower[LowerW-1:0]};

  // carry into the upper half of a two-pass difference
  assign chain_carry_o = sum_o[HalfW] ^ operand_x_i[HalfW] ^ addend[HalfW];

  // value outside [-bound, bound], with the ones' complement as magnitude
  logic [WorkW-1:0] magnitude;

  assign negative_o = compare_i[WorkW-1];
  assign magnitude  = compare_i ^ {WorkW{negative_o}};
  assign exceeds_o  = magnitude > WorkW'(bound_i) || (negative_o && magnitude == WorkW'(bound_i));

  // E saturated from its high bits and its low half
  always_comb begin
    error_o = error_low_i;
    if (error_high_i != {ErrorHighW{error_low_i[HalfW-1]}}) begin
      error_o = error_high_i[ErrorHighW-1] ? ErrorMin : ErrorMax;
    end
  end

endmodule
