// =============================================================================
// dzg_ldpc_cnu_add.sv : saturating add of a sign-magnitude C2V
// =============================================================================

module dzg_ldpc_cnu_add
  import dzg_ldpc_pkg::*;
(
    input  logic [    APP_W-1:0] add_value,
    input  logic                 add_minus,
    input  logic [C2V_MAG_W-1:0] add_mag,
    output logic [    APP_W-1:0] add_sum
);

  localparam logic [APP_W-1:0] PosMax = APP_W'(APP_MAX);
  localparam logic [APP_W-1:0] NegMax = APP_W'(-APP_MAX);
  localparam logic [APP_W-1:0] NegOut = {1'b1, {(APP_W - 1) {1'b0}}};

  // One 8-bit adder, subtracting through the inverted operand and carry in.
  // Only an addition can leave the top and only a subtraction the bottom,
  // and the most negative code is folded onto -127 to keep the range even.
  logic [APP_W-1:0] operand;
  logic [APP_W-1:0] sum;
  logic             over_top;
  logic             over_bottom;

  assign operand     = add_minus ? ~APP_W'(add_mag) : APP_W'(add_mag);
  assign sum         = add_value + operand + APP_W'(add_minus);
  assign over_top    = !add_minus && !add_value[APP_W-1] && sum[APP_W-1];
  assign over_bottom = (add_minus && add_value[APP_W-1] && !sum[APP_W-1]) || (sum == NegOut);

  always_comb begin
    if (over_top) begin
      add_sum = PosMax;
    end else if (over_bottom) begin
      add_sum = NegMax;
    end else begin
      add_sum = sum;
    end
  end

endmodule
